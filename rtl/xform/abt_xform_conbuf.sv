// Constraint turnaround: keeps taps 64..127 of the constraint IFFT and feeds them to the FFT.
`include "abt_assert.svh"

module abt_xform_conbuf
  import abt_pkg::*;
  import abt_xform_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  xf_stream_t ifft_i,   // constraint IFFT output, time points in path order
    output xf_stream_t fft_o     // [taps 0..63 zeroed, taps 64..127] in natural order
);

  localparam int unsigned Words = NUM_SLOTS / 2;
  localparam int unsigned WordW = 2 * XF_W;
  localparam int unsigned DelayW = $clog2(CON_READ + 1);

  logic take;
  logic start;

  assign take  = ifft_i.valid && (ifft_i.tag.kind == XF_CON_IFFT);
  assign start = take && ifft_i.first;

  // JOB CONTEXT
  // The buffer holds two jobs, because a job's reads end in the cycle before the next job's
  // reads start, while that job is already writing. Each parity has its own read timer.
  localparam int unsigned PeakW = XF_W - 1;
  localparam int unsigned ShiftW = $clog2(XF_W);

  logic                                     write_parity_q;
  logic        [         1:0]               pending_q;
  logic        [         1:0][  DelayW-1:0] count_q;
  xf_tag_t     [         1:0]               job_tag_q;
  logic signed [         1:0][XF_EXP_W-1:0] job_exp_q;
  logic        [         1:0][   PeakW-1:0] peak_q;
  logic                                     reading_q;
  logic        [         5:0]               read_idx_q;
  logic                                     read_parity_q;
  xf_tag_t                                  read_tag_q;
  logic signed [XF_EXP_W-1:0]               read_exp_q;
  logic        [  ShiftW-1:0]               read_shift_q;
  logic                                     write_parity;
  logic                                     launch;
  logic                                     launch_parity;
  logic        [  ShiftW-1:0]               launch_shift;

  assign write_parity  = start ? ~write_parity_q : write_parity_q;
  assign launch        = pending_q[0] && (count_q[0] == '0) || pending_q[1] && (count_q[1] == '0);
  assign launch_parity = !(pending_q[0] && (count_q[0] == '0));

  // TAIL PEAK
  // Taps 64..127 are small against the coefficients, so they are scaled up to fill the
  // stream word before the FFT, which would otherwise round most of them away. The shift is
  // the number of spare sign bits of the largest tail point, limited so that the exponent
  // stays in range.
  function automatic logic [PeakW-1:0] sign_changes(xf_cplx_t value);
    return (value.re[XF_W-2:0] ^ value.re[XF_W-1:1]) | (value.im[XF_W-2:0] ^ value.im[XF_W-1:1]);
  endfunction

  always_comb begin
    logic [ShiftW-1:0] spare;
    logic signed [XF_EXP_W+1:0] room;
    spare = ShiftW'(PeakW);
    for (int bit_index = 0; bit_index < PeakW; bit_index++) begin
      if (peak_q[launch_parity][bit_index]) begin
        spare = ShiftW'(PeakW - 1 - bit_index);
      end
    end
    room = (XF_EXP_W + 2)'($signed(job_exp_q[launch_parity])) +
        (XF_EXP_W + 2)'(1 <<< (XF_EXP_W - 1));
    if (room < 0) begin
      launch_shift = '0;
    end else if (room < (XF_EXP_W + 2)'(spare)) begin
      launch_shift = ShiftW'(room);
    end else begin
      launch_shift = spare;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_parity_q <= 1'b0;
      pending_q      <= '0;
      count_q        <= '0;
      job_tag_q      <= '0;
      job_exp_q      <= '0;
      peak_q         <= '0;
      reading_q      <= 1'b0;
      read_idx_q     <= '0;
      read_parity_q  <= 1'b0;
      read_tag_q     <= '0;
      read_exp_q     <= '0;
      read_shift_q   <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
      reading_q <= 1'b0;
    end else begin
      write_parity_q <= write_parity;
      for (int parity = 0; parity < 2; parity++) begin
        if (pending_q[parity] && (count_q[parity] != '0)) begin
          count_q[parity] <= count_q[parity] - DelayW'(1);
        end
      end

      if (launch) begin
        pending_q[launch_parity] <= 1'b0;
        reading_q                <= 1'b1;
        read_idx_q               <= '0;
        read_parity_q            <= launch_parity;
        read_tag_q               <= job_tag_q[launch_parity];
        read_exp_q               <= job_exp_q[launch_parity] - XF_EXP_W'(launch_shift);
        read_shift_q             <= launch_shift;
      end else if (reading_q) begin
        read_idx_q <= read_idx_q + 6'd1;
        if (read_idx_q == 6'(NUM_SLOTS - 1)) begin
          reading_q <= 1'b0;
        end
      end

      if (start) begin
        pending_q[write_parity] <= 1'b1;
        count_q[write_parity]   <= DelayW'(CON_READ - 1);
        job_tag_q[write_parity] <= ifft_i.tag;
        job_exp_q[write_parity] <= ifft_i.exp;
        peak_q[write_parity]    <= '0;
      end else if (take && ifft_i.idx[5]) begin
        peak_q[write_parity] <= peak_q[write_parity] | sign_changes(ifft_i.data);
      end
    end
  end

  // TAP STORE
  logic [WordW-1:0] rd_word;

  abt_ram_1r1w #(
      .DEPTH(2 * Words),
      .WIDTH(WordW),
      .GATED(1'b1)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (reading_q && read_idx_q[5]),
      .rd_addr_i({read_parity_q, read_idx_q[4:0]}),
      .rd_data_o(rd_word),
      .wr_en_i  (take && ifft_i.idx[5]),
      .wr_addr_i({write_parity, ifft_i.idx[4:0]}),
      .wr_data_i(ifft_i.data)
  );

  // STREAM
  logic                       out_valid_q;
  logic        [         5:0] out_idx_q;
  xf_tag_t                    out_tag_q;
  logic signed [XF_EXP_W-1:0] out_exp_q;
  logic        [  ShiftW-1:0] out_shift_q;
  xf_cplx_t                   tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      out_tag_q   <= '0;
      out_exp_q   <= '0;
      out_shift_q <= '0;
    end else begin
      out_valid_q <= reading_q;
      out_idx_q   <= read_idx_q;
      out_tag_q   <= read_tag_q;
      out_exp_q   <= read_exp_q;
      out_shift_q <= read_shift_q;
    end
  end

  assign tail = xf_cplx_t'(rd_word);

  always_comb begin
    fft_o       = '0;
    fft_o.valid = out_valid_q;
    fft_o.first = out_valid_q && (out_idx_q == '0);
    fft_o.last  = out_valid_q && (out_idx_q == 6'(NUM_SLOTS - 1));
    fft_o.idx   = out_idx_q;
    if (out_idx_q[5]) begin
      fft_o.data.re = tail.re <<< out_shift_q;
      fft_o.data.im = tail.im <<< out_shift_q;
    end
    fft_o.exp      = out_exp_q;
    fft_o.tag      = out_tag_q;
    fft_o.tag.kind = XF_CON_FFT;
  end

  logic unused_last;
  assign unused_last = ifft_i.last;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(control_known, {take, start, reading_q, out_valid_q})
  `ABT_ASSERT_IMPLY(no_launch_overlap, launch, !reading_q || (read_idx_q == 6'(NUM_SLOTS - 1)))
  `ABT_ASSERT_IMPLY(one_launch, launch, !(pending_q[0] && pending_q[1] && count_q[0] == count_q[1]))
  `ABT_ASSERT_IMPLY(parity_free, start, !pending_q[write_parity])
  `ABT_ASSERT_IMPLY(
      tail_not_scaled_out, out_valid_q && out_idx_q[5],
      ((tail.re <<< out_shift_q) >>> out_shift_q) == tail.re && ((tail.im <<< out_shift_q) >>> out_shift_q) == tail.im)

endmodule

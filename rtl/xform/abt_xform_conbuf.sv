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
  // The buffer holds two jobs, because a job's last reads come after the next job's first
  // writes.
  logic                       write_parity_q;
  logic                       wait_q;
  logic        [  DelayW-1:0] wait_count_q;
  xf_tag_t                    wait_tag_q;
  logic signed [XF_EXP_W-1:0] wait_exp_q;
  logic                       reading_q;
  logic        [         5:0] read_idx_q;
  logic                       read_parity_q;
  xf_tag_t                    read_tag_q;
  logic signed [XF_EXP_W-1:0] read_exp_q;
  logic                       write_parity;

  assign write_parity = start ? ~write_parity_q : write_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_parity_q <= 1'b0;
      wait_q         <= 1'b0;
      wait_count_q   <= '0;
      wait_tag_q     <= '0;
      wait_exp_q     <= '0;
      reading_q      <= 1'b0;
      read_idx_q     <= '0;
      read_parity_q  <= 1'b0;
      read_tag_q     <= '0;
      read_exp_q     <= '0;
    end else if (flush_i) begin
      wait_q    <= 1'b0;
      reading_q <= 1'b0;
    end else begin
      write_parity_q <= write_parity;
      if (start) begin
        wait_q       <= 1'b1;
        wait_count_q <= DelayW'(CON_READ - 1);
        wait_tag_q   <= ifft_i.tag;
        wait_exp_q   <= ifft_i.exp;
      end else if (wait_q) begin
        wait_count_q <= wait_count_q - DelayW'(1);
        if (wait_count_q == '0) begin
          wait_q <= 1'b0;
        end
      end

      if (wait_q && (wait_count_q == '0)) begin
        reading_q     <= 1'b1;
        read_idx_q    <= '0;
        read_parity_q <= write_parity_q;
        read_tag_q    <= wait_tag_q;
        read_exp_q    <= wait_exp_q;
      end else if (reading_q) begin
        read_idx_q <= read_idx_q + 6'd1;
        if (read_idx_q == 6'(NUM_SLOTS - 1)) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  // TAP STORE
  logic [WordW-1:0] rd_word;

  abt_ram_1r1w #(
      .DEPTH(2 * Words),
      .WIDTH(WordW)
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      out_tag_q   <= '0;
      out_exp_q   <= '0;
    end else begin
      out_valid_q <= reading_q;
      out_idx_q   <= read_idx_q;
      out_tag_q   <= read_tag_q;
      out_exp_q   <= read_exp_q;
    end
  end

  always_comb begin
    fft_o          = '0;
    fft_o.valid    = out_valid_q;
    fft_o.first    = out_valid_q && (out_idx_q == '0);
    fft_o.last     = out_valid_q && (out_idx_q == 6'(NUM_SLOTS - 1));
    fft_o.idx      = out_idx_q;
    fft_o.data     = out_idx_q[5] ? xf_cplx_t'(rd_word) : '0;
    fft_o.exp      = out_exp_q;
    fft_o.tag      = out_tag_q;
    fft_o.tag.kind = XF_CON_FFT;
  end

  logic unused_last;
  assign unused_last = ifft_i.last;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(control_known, {take, start, reading_q, out_valid_q})
  `ABT_ASSERT_IMPLY(no_launch_overlap, wait_q && (wait_count_q == '0),
                    !reading_q || (read_idx_q == 6'(NUM_SLOTS - 1)))
  `ABT_ASSERT_IMPLY(one_job_waiting, start, !wait_q)

endmodule

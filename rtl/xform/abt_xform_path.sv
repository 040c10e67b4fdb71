// One transform path: 128-point real FFT or IFFT at one point per cycle.
`include "abt_assert.svh"

module abt_xform_path
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
#(
    parameter type in_t = xf_stream_t,  // input stream
    parameter int unsigned CORE_WIDTH = CORE_W,  // core word component
    parameter int unsigned IN_ZERO_BITS = 0,  // forward-only path: low data bits always zero
    parameter bit INVERSE_ONLY = 1'b0  // every job is an inverse transform
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,    // drop every job in flight (pipeline restart)
    input  in_t        in_i,
    input  logic       inverse_i,  // with in_i.first: the job is an inverse transform
    input  logic       flip_i,     // with in_i.first: multiply the inverse input by (-1)^k
    input  logic       fine_i,     // with in_i.first: the output keeps two more bits
    output xf_stream_t out_o
);

  typedef struct packed {
    logic signed [CORE_WIDTH-1:0] re;
    logic signed [CORE_WIDTH-1:0] im;
  } core_t;

  localparam int unsigned Jobs = 2;  // descriptors in flight
  localparam int unsigned PtrW = $clog2(Jobs);
  localparam int unsigned CountW = $clog2(INV_LATENCY + 1);

  `ABT_STATIC_ASSERT((FWD_LATENCY < Jobs * NUM_SLOTS) && (INV_LATENCY < Jobs * NUM_SLOTS),
                     "path latency exceeds the descriptor ring")

  function automatic logic [5:0] bitrev6(logic [5:0] value);
    return {value[0], value[1], value[2], value[3], value[4], value[5]};
  endfunction

  // INPUT REGISTER
  in_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= in_i;
    end
  end

  // FRAME POSITION
  // The frame position and the job's direction are registered from the unregistered first
  // point, so that they switch together with in_q and no control path starts at in_q.
  logic       start_next;
  logic       start;
  logic [5:0] frame_pos;
  logic       inverse;
  logic       inverse_job;
  logic       flip;
  logic       fine;
  logic       out_fine;  // fine flag of the job being converted at the output

  assign start_next = in_i.valid && in_i.first;
  assign start = in_q.valid && in_q.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_pos   <= '0;
      inverse_job <= 1'b0;
      flip        <= 1'b0;
      fine        <= 1'b0;
    end else begin
      frame_pos <= start_next ? '0 : frame_pos + 6'd1;
      if (start_next) begin
        inverse_job <= inverse_i;
        flip        <= flip_i;
        fine        <= fine_i;
      end
    end
  end

  // An inverse-only path holds its direction from reset, so none of the forward logic is built.
  assign inverse = INVERSE_ONLY || inverse_job;

  // PAIRING BUFFER
  // Forward: the core writes its output here and the split reads bin pairs in slot order.
  // Inverse: the merge writes bin pairs and the core reads the bins in natural order. The
  // address of every bin comes from the generated tables.
  localparam int unsigned BufW = 2 * CORE_WIDTH;
  localparam int unsigned BufAddrW = $clog2(BUFFER_DEPTH);

  logic                      buf_wr_en;
  logic       [BufAddrW-1:0] buf_wr_addr;
  core_t                     buf_wr_data;
  logic       [BufAddrW-1:0] buf_rd_addr;
  logic       [    BufW-1:0] buf_rd_word;
  core_t                     buf_rd_data;

  abt_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(BufW),
      .GATED(1'b1)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (1'b1),
      .rd_addr_i(buf_rd_addr),
      .rd_data_o(buf_rd_word),
      .wr_en_i  (buf_wr_en),
      .wr_addr_i(buf_wr_addr),
      .wr_data_i(buf_wr_data)
  );

  assign buf_rd_data = core_t'(buf_rd_word);

  // CORE
  logic       [5:0] core_pos_in;
  core_t            core_data_in;
  logic       [5:0] core_pos_out;
  core_t            core_data_out;

  always_comb begin
    if (inverse) begin
      core_pos_in  = frame_pos - 6'(CORE_READ_OFFSET + 1);
      core_data_in = buf_rd_data;
    end else begin
      core_pos_in     = frame_pos;
      core_data_in.re = CORE_WIDTH'(in_q.data.re) <<< CORE_FRAC;
      core_data_in.im = CORE_WIDTH'(in_q.data.im) <<< CORE_FRAC;
    end
  end

  localparam int unsigned CoreZeroBits = (IN_ZERO_BITS > 0) ? IN_ZERO_BITS + CORE_FRAC : 0;

  abt_xform_core #(
      .core_t      (core_t),
      .IN_ZERO_BITS(CoreZeroBits)
  ) u_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (core_pos_in),
      .data_i(core_data_in),
      .pos_o (core_pos_out),
      .data_o(core_data_out)
  );

  // SPLIT AND MERGE
  logic       [5:0] pair_idx;
  core_t            pair_elem;
  logic       [5:0] read_idx;
  logic       [5:0] pair_slot;
  xf_cplx_t         pair_fwd;
  core_t            pair_inv;

  assign read_idx = core_pos_out - 6'(SPLIT_READ_OFFSET);

  always_comb begin
    if (inverse) begin
      pair_idx     = frame_pos;
      pair_elem.re = CORE_WIDTH'(in_q.data.re);
      pair_elem.im = CORE_WIDTH'(in_q.data.im);
      buf_rd_addr  = BufAddrW'(INV_READ_ADDR[frame_pos-6'(CORE_READ_OFFSET)]);
      buf_wr_en    = 1'b1;
      buf_wr_addr  = BufAddrW'(INV_WRITE_ADDR[pair_slot]);
      buf_wr_data  = pair_inv;
    end else begin
      pair_idx    = read_idx - 6'd1;
      pair_elem   = buf_rd_data;
      buf_rd_addr = BufAddrW'(FWD_READ_ADDR[read_idx]);
      buf_wr_en   = 1'b1;
      buf_wr_addr = BufAddrW'(FWD_WRITE_ADDR[core_pos_out]);
      buf_wr_data = core_data_out;
    end
  end

  abt_xform_pair #(
      .core_t(core_t)
  ) u_pair (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .inverse_i(inverse),
      .flip_i   (flip),
      .fine_i   (out_fine),
      .pidx_i   (pair_idx),
      .elem_i   (pair_elem),
      .slot_o   (pair_slot),
      .fwd_o    (pair_fwd),
      .inv_o    (pair_inv)
  );

  // INVERSE OUTPUT
  // The core ran the inverse on swapped words, so the swap is undone here. Position k holds
  // time point bitrev6(k).
  localparam int unsigned RoundW = CORE_WIDTH + 1;
  localparam logic signed [RoundW-1:0] RoundHalf = RoundW'(1) <<< (CORE_FRAC - 1);
  localparam logic signed [XF_W-1:0] OutMax = {1'b0, {(XF_W - 1) {1'b1}}};
  localparam logic signed [XF_W-1:0] OutMin = {1'b1, {(XF_W - 1) {1'b0}}};

  function automatic logic signed [XF_W-1:0] to_stream(logic signed [CORE_WIDTH-1:0] value);
    logic signed [RoundW-1:0] scaled;
    scaled = (RoundW'(value) + RoundHalf) >>> CORE_FRAC;
    if (scaled > RoundW'(OutMax)) begin
      return OutMax;
    end
    if (scaled < RoundW'(OutMin)) begin
      return OutMin;
    end
    return scaled[XF_W-1:0];
  endfunction

  // A fine job takes the core value with its fraction bits, two bits lower in exponent.
  function automatic logic signed [XF_W-1:0] to_stream_fine(logic signed [CORE_WIDTH-1:0] value);
    if (value > CORE_WIDTH'(OutMax)) begin
      return OutMax;
    end
    if (value < CORE_WIDTH'(OutMin)) begin
      return OutMin;
    end
    return value[XF_W-1:0];
  endfunction

  xf_cplx_t       time_data_q;
  logic     [5:0] time_pos_q;

  always_ff @(posedge clk_i) begin
    if (out_fine) begin
      time_data_q.re <= to_stream_fine(core_data_out.im);
      time_data_q.im <= to_stream_fine(core_data_out.re);
    end else begin
      time_data_q.re <= to_stream(core_data_out.im);
      time_data_q.im <= to_stream(core_data_out.re);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_pos_q <= '0;
    end else begin
      time_pos_q <= core_pos_out;
    end
  end

  // JOB DESCRIPTORS
  typedef struct packed {
    xf_tag_t                    tag;
    logic signed [XF_EXP_W-1:0] exp;
    logic                       fine;
  } desc_t;

  desc_t                    desc_q     [Jobs];
  desc_t                    out_desc_q;
  logic        [  Jobs-1:0] pending_q;
  logic        [CountW-1:0] count_q    [Jobs];
  logic        [  PtrW-1:0] push_ptr_q;
  logic        [  PtrW-1:0] pop_ptr_q;
  logic                     fire;
  desc_t                    in_desc;
  logic signed [XF_EXP_W:0] exp_sum;

  logic signed [XF_EXP_W:0] exp_step;

  always_comb begin
    if (!inverse) begin
      exp_step = (XF_EXP_W + 1)'(fine ? FWD_EXP_STEP - CORE_FRAC : FWD_EXP_STEP);
    end else if (fine) begin
      exp_step = (XF_EXP_W + 1)'(INV_EXP_STEP - CORE_FRAC);
    end else begin
      exp_step = (XF_EXP_W + 1)'(INV_EXP_STEP);
    end
  end

  assign exp_sum = (XF_EXP_W + 1)'(in_q.exp) + exp_step;
  assign in_desc.tag = in_q.tag;
  assign in_desc.exp = exp_sum[XF_EXP_W-1:0];
  assign in_desc.fine = fine;
  assign fire = pending_q[pop_ptr_q] && (count_q[pop_ptr_q] == '0);

  // The first output point is converted in the cycle of fire, before out_desc_q is loaded.
  assign out_fine = fire ? desc_q[pop_ptr_q].fine : out_desc_q.fine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      push_ptr_q <= '0;
      pop_ptr_q  <= '0;
      for (int i = 0; i < Jobs; i++) begin
        count_q[i] <= '0;
        desc_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < Jobs; i++) begin
        if (pending_q[i] && (count_q[i] != '0)) begin
          count_q[i] <= count_q[i] - CountW'(1);
        end
      end
      if (fire) begin
        pending_q[pop_ptr_q] <= 1'b0;
        pop_ptr_q            <= pop_ptr_q + PtrW'(1);
      end
      if (start) begin
        pending_q[push_ptr_q] <= 1'b1;
        count_q[push_ptr_q]   <= CountW'((inverse ? INV_LATENCY : FWD_LATENCY) - 3);
        desc_q[push_ptr_q]    <= in_desc;
        push_ptr_q            <= push_ptr_q + PtrW'(1);
      end
      if (flush_i) begin
        pending_q  <= '0;
        push_ptr_q <= '0;
        pop_ptr_q  <= '0;
      end
    end
  end

  // OUTPUT
  logic       out_active_q;
  logic [5:0] out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_active_q <= 1'b0;
      out_count_q  <= '0;
      out_desc_q   <= '0;
    end else begin
      if (fire) begin
        out_active_q <= 1'b1;
        out_count_q  <= '0;
        out_desc_q   <= desc_q[pop_ptr_q];
      end else if (out_active_q) begin
        out_count_q <= out_count_q + 6'd1;
        if (out_count_q == 6'(NUM_SLOTS - 1)) begin
          out_active_q <= 1'b0;
        end
      end
      if (flush_i) begin
        out_active_q <= 1'b0;
      end
    end
  end

  always_comb begin
    out_o       = '0;
    out_o.valid = out_active_q;
    out_o.first = out_active_q && (out_count_q == '0);
    out_o.last  = out_active_q && (out_count_q == 6'(NUM_SLOTS - 1));
    out_o.idx   = inverse ? bitrev6(time_pos_q) : pair_slot;
    out_o.data  = inverse ? time_data_q : pair_fwd;
    out_o.exp   = out_desc_q.exp;
    out_o.tag   = out_desc_q.tag;
  end

  logic unused_in_last;
  assign unused_in_last = in_q.last;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(in_control_known, {in_i.valid, in_i.first})
  `ABT_ASSERT_IMPLY(in_data_known, in_i.valid, !$isunknown({in_i.data, in_i.exp, in_i.idx}))
  `ABT_ASSERT_IMPLY(job_in_phase, start_next && !flush_i && (pending_q != '0 || out_active_q),
                    frame_pos == 6'(NUM_SLOTS - 1))
  `ABT_ASSERT_IMPLY(direction_kept, start_next && !flush_i && (pending_q != '0 || out_active_q),
                    inverse_i == inverse)
  `ABT_ASSERT_IMPLY(input_in_order, in_q.valid && !start, in_q.idx == frame_pos)
  `ABT_ASSERT_IMPLY(input_first_idx, start, in_q.idx == '0)
  `ABT_ASSERT_IMPLY(exponent_in_range, start,
                    exp_sum == (XF_EXP_W + 1)'(signed'(exp_sum[XF_EXP_W-1:0])))
  `ABT_ASSERT_IMPLY(ring_not_full, start, !pending_q[push_ptr_q])
  `ABT_ASSERT_IMPLY(output_aligned, out_o.first, out_o.idx == '0)
  `ABT_ASSERT_IMPLY(output_known, out_o.valid, !$isunknown(out_o.data))
  `ABT_ASSERT_KNOWN(output_control_known, {out_o.valid, out_o.first, out_o.last})

  if (IN_ZERO_BITS > 0) begin : g_zero_assert
    localparam logic [XF_W-1:0] InputMask = ~('1 << IN_ZERO_BITS);

    `ABT_ASSERT(input_low_zero, ((in_i.data.re | in_i.data.im) & InputMask) == '0)
    `ABT_ASSERT_IMPLY(forward_only, start_next, !inverse_i)
  end

  if (INVERSE_ONLY) begin : g_inverse_assert
    `ABT_ASSERT_IMPLY(inverse_only, start_next, inverse_i)
  end

endmodule

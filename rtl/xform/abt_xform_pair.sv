// Split (forward) and merge (inverse) of the real transform on bin pairs k and 64 - k.
`include "abt_assert.svh"

module abt_xform_pair
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
#(
    parameter type core_t = core_cplx_t  // core word
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    inverse_i,  // path direction, constant while busy
    input  logic                    flip_i,     // negate odd bins of the current inverse job
    input  logic                    fine_i,     // forward result keeps two more bits
    input  logic       [SLOT_W-1:0] pidx_i,     // 2j for the first element of period j
    input  core_t                   elem_i,
    output logic       [SLOT_W-1:0] slot_o,     // 2j + 1 for the second result
    output xf_cplx_t                fwd_o,      // forward result, stream format
    output core_t                   inv_o       // inverse result, swapped for the core
);

  localparam int unsigned CoreW = $bits(core_t) / 2;

  localparam int unsigned AbW = CoreW + 2;
  localparam int unsigned ProdW = AbW + TW_W;
  localparam int unsigned SumW = AbW + 2;
  localparam logic signed [ProdW-1:0] ProdHalf = ProdW'(1) <<< (TW_FRAC - 1);
  localparam int unsigned OutShift = 2 + CORE_FRAC;  // the 1/4 of the split formula
  localparam logic signed [SumW-1:0] OutHalf = SumW'(1) <<< (OutShift - 1);
  localparam int unsigned FineShift = OutShift - CORE_FRAC;
  localparam logic signed [SumW-1:0] FineHalf = SumW'(1) <<< (FineShift - 1);
  localparam logic signed [XF_W-1:0] OutMax = {1'b0, {(XF_W - 1) {1'b1}}};
  localparam logic signed [XF_W-1:0] OutMin = {1'b1, {(XF_W - 1) {1'b0}}};

  typedef logic [4:0] period_t;

  logic    phase_odd;
  period_t period;

  assign phase_odd = pidx_i[0];
  assign period = pidx_i[5:1];

  // PHASE CLOCKS
  // Every register below but the outputs loads on one phase of the period only. A half-rate
  // gated clock per phase replaces the enable multiplexer on each of their bits.
  logic clk_odd;
  logic clk_even;

  abt_clk_gate u_gate_odd (
      .clk_i    (clk_i),
      .en_i     (phase_odd),
      .test_en_i(1'b0),
      .clk_o    (clk_odd)
  );

  abt_clk_gate u_gate_even (
      .clk_i    (clk_i),
      .en_i     (!phase_odd),
      .test_en_i(1'b0),
      .clk_o    (clk_even)
  );

  // FIRST ELEMENT
  core_t first_q;

  always_ff @(posedge clk_even) begin
    first_q <= elem_i;
  end

  // SUM AND DIFFERENCE
  // Period 0 carries bin 0 (with 64) and bin 32, which pair with themselves. Their results
  // go through the sum and difference registers directly and the products are forced to zero.
  logic signed [AbW-1:0] a_re;
  logic signed [AbW-1:0] a_im;
  logic signed [AbW-1:0] b_re;
  logic signed [AbW-1:0] b_im;
  logic signed [AbW-1:0] e1_re;
  logic signed [AbW-1:0] e1_im;
  logic signed [AbW-1:0] e2_re;
  logic signed [AbW-1:0] e2_im;

  assign e1_re = AbW'(first_q.re);
  assign e1_im = AbW'(first_q.im);
  assign e2_re = AbW'(elem_i.re);
  assign e2_im = AbW'(elem_i.im);

  always_comb begin
    if (period == '0) begin
      a_re = e1_re + e1_im;
      a_im = e1_re - e1_im;
      if (!inverse_i) begin
        a_re = a_re <<< 1;
        a_im = a_im <<< 1;
      end
      b_re = e2_re <<< 1;
      b_im = -(e2_im <<< 1);
    end else begin
      a_re = e1_re + e2_re;
      a_im = e1_im - e2_im;
      b_re = e1_re - e2_re;
      b_im = e1_im + e2_im;
    end
  end

  logic signed [ AbW-1:0] a_re_q;
  logic signed [ AbW-1:0] a_im_q;
  logic signed [ AbW-1:0] b_re_q;
  logic signed [ AbW-1:0] b_im_q;
  period_t                period_q;
  logic                   flip_q;
  logic signed [TW_W-1:0] tw_re_q;
  logic signed [TW_W-1:0] tw_im_q;

  always_ff @(posedge clk_odd) begin
    a_re_q <= a_re;
    a_im_q <= a_im;
    b_re_q <= b_re;
    b_im_q <= b_im;
  end

  always_ff @(posedge clk_odd or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      flip_q   <= 1'b0;
    end else begin
      period_q <= period;
      flip_q   <= flip_i && inverse_i && PAIR_FIRST_BIN[period][0];
    end
  end

  // The twiddle of the period is looked up with the period register, so the
  // table stays off the multiplier path.
  always_ff @(posedge clk_odd) begin
    tw_re_q <= SPLIT_TW_RE[period];
    tw_im_q <= SPLIT_TW_IM[period];
  end

  // PRODUCTS
  // Even cycles form tr*b_re and ti*b_im, odd cycles tr*b_im and ti*b_re.
  logic signed [ProdW-1:0] prod_a_q;
  logic signed [ProdW-1:0] prod_b_q;

  always_ff @(posedge clk_i) begin
    prod_a_q <= ProdW'(tw_re_q) * ProdW'(phase_odd ? b_im_q : b_re_q);
    prod_b_q <= ProdW'(tw_im_q) * ProdW'(phase_odd ? b_re_q : b_im_q);
  end

  // ROTATED DIFFERENCE
  // Forward uses t = -j W128^k, inverse its conjugate.
  logic signed [ProdW-1:0] rot_re_full;
  logic signed [ProdW-1:0] rot_im_full;
  logic signed [  AbW-1:0] rot_re_q;
  logic signed [  AbW-1:0] rot_im_q;

  assign rot_re_full = (inverse_i ? prod_a_q + prod_b_q : prod_a_q - prod_b_q) + ProdHalf;
  assign rot_im_full = (inverse_i ? prod_a_q - prod_b_q : prod_a_q + prod_b_q) + ProdHalf;

  logic signed [AbW-1:0] a_re_d_q;
  logic signed [AbW-1:0] a_im_d_q;
  logic signed [AbW-1:0] b_re_d_q;
  logic signed [AbW-1:0] b_im_d_q;
  period_t               period_d_q;
  logic                  flip_d_q;

  always_ff @(posedge clk_odd) begin
    rot_re_q <= (period_q == '0) ? '0 : AbW'(rot_re_full >>> TW_FRAC);
    a_re_d_q <= a_re_q;
    a_im_d_q <= a_im_q;
    b_re_d_q <= b_re_q;
    b_im_d_q <= b_im_q;
  end

  always_ff @(posedge clk_even) begin
    rot_im_q <= (period_d_q == '0) ? '0 : AbW'(rot_im_full >>> TW_FRAC);
  end

  always_ff @(posedge clk_odd or negedge rst_ni) begin
    if (!rst_ni) begin
      period_d_q <= '0;
      flip_d_q   <= 1'b0;
    end else begin
      period_d_q <= period_q;
      flip_d_q   <= flip_q;
    end
  end

  // RESULTS
  // First slot: a + t*b. Second slot: conj(a - t*b), or the bin 32 word in period 0.
  logic signed [SumW-1:0] first_re;
  logic signed [SumW-1:0] first_im;
  logic signed [SumW-1:0] second_re;
  logic signed [SumW-1:0] second_im;

  assign first_re = SumW'(a_re_d_q) + SumW'(rot_re_q);
  assign first_im = SumW'(a_im_d_q) + SumW'(rot_im_q);

  always_comb begin
    if (period_d_q == '0) begin
      second_re = SumW'(b_re_d_q);
      second_im = SumW'(b_im_d_q);
    end else begin
      second_re = SumW'(a_re_d_q) - SumW'(rot_re_q);
      second_im = SumW'(rot_im_q) - SumW'(a_im_d_q);
    end
  end

  function automatic logic signed [XF_W-1:0] to_output(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] scaled;
    if (fine_i) begin
      scaled = (value + FineHalf) >>> FineShift;
    end else begin
      scaled = (value + OutHalf) >>> OutShift;
    end
    if (scaled > SumW'(OutMax)) begin
      return OutMax;
    end
    if (scaled < SumW'(OutMin)) begin
      return OutMin;
    end
    return scaled[XF_W-1:0];
  endfunction

  function automatic core_t to_core(logic signed [SumW-1:0] re, logic signed [SumW-1:0] im,
                                         logic negate);
    core_t word;
    logic signed [ CoreW-1:0] out_re;
    logic signed [ CoreW-1:0] out_im;
    out_re  = CoreW'(negate ? -re : re);
    out_im  = CoreW'(negate ? -im : im);
    word.re = out_im;  // swapped: the core runs the inverse as a forward DFT
    word.im = out_re;
    return word;
  endfunction

  xf_cplx_t   second_fwd_q;
  core_t second_inv_q;

  always_ff @(posedge clk_i) begin
    if (phase_odd) begin
      fwd_o.re <= to_output(first_re);
      fwd_o.im <= to_output(first_im);
      inv_o    <= to_core(first_re, first_im, flip_d_q);
    end else begin
      fwd_o <= second_fwd_q;
      inv_o <= second_inv_q;
    end
  end

  always_ff @(posedge clk_odd) begin
    second_fwd_q <= '{re: to_output(second_re), im: to_output(second_im)};
    second_inv_q <= to_core(second_re, second_im, flip_d_q);
  end

  period_t second_period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o <= '0;
    end else if (phase_odd) begin
      slot_o <= {period_d_q, 1'b0};
    end else begin
      slot_o <= {second_period_q, 1'b1};
    end
  end

  always_ff @(posedge clk_odd or negedge rst_ni) begin
    if (!rst_ni) begin
      second_period_q <= '0;
    end else begin
      second_period_q <= period_d_q;
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(slot_known, slot_o)
  `ABT_ASSERT_KNOWN(phase_known, phase_odd)

  logic unused_high;
  assign unused_high = ^{rot_re_full[TW_FRAC-1:0], rot_im_full[TW_FRAC-1:0]};

endmodule

// Position-controlled rotation by a power of W8, with the 1/sqrt(2) product built from shifts.
`include "abt_assert.svh"

module abt_xform_rot8
  import abt_pkg::*;
  import abt_xform_pkg::*;
#(
    parameter type core_t = core_cplx_t,  // core word
    parameter int unsigned BIT = 5  // position bit that selects the rotated half
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [5:0] pos_i,
    input  core_t            data_i,
    output logic       [5:0] pos_o,
    output core_t            data_o
);

  localparam int unsigned CoreW = $bits(core_t) / 2;

  localparam int unsigned PairW = CoreW + 1;
  localparam int unsigned ProdW = PairW + INV_SQRT2_FRAC;

  `ABT_STATIC_ASSERT((BIT >= 2) && (BIT <= 5), "rotation select bit out of range")

  // Position bits below BIT give the power m of W8 for the rotated half: m[1] selects -j and
  // m[0] selects a further W8 = (1 - j)/sqrt(2).
  logic rotate;
  logic by_minus_j;
  logic by_w8;

  assign rotate = pos_i[BIT];
  assign by_minus_j = rotate && pos_i[BIT-1];
  assign by_w8 = rotate && pos_i[BIT-2];

  // STAGE 1: -j AND PRE-ADD
  core_t                   turned;
  logic signed [PairW-1:0] pre_sum;
  logic signed [PairW-1:0] pre_diff;

  always_comb begin
    turned = data_i;
    if (by_minus_j) begin
      turned.re = data_i.im;
      turned.im = -data_i.re;
    end
  end

  assign pre_sum  = PairW'(turned.re) + PairW'(turned.im);
  assign pre_diff = PairW'(turned.im) - PairW'(turned.re);

  // A point that takes W8 needs only its sum and difference, and any other point only its
  // turned value, so the two share one register.
  localparam int unsigned HoldW = 2 * PairW;

  logic        [HoldW-1:0] hold_q;
  logic                    by_w8_q;
  logic        [      5:0] pos_q;
  core_t                   held_turned;
  logic signed [PairW-1:0] held_sum;
  logic signed [PairW-1:0] held_diff;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      by_w8_q <= 1'b0;
      pos_q   <= '0;
    end else begin
      by_w8_q <= by_w8;
      pos_q   <= pos_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= by_w8 ? {pre_sum, pre_diff} : HoldW'(turned);
  end

  assign held_turned = core_t'(hold_q[$bits(core_t)-1:0]);
  assign held_sum = hold_q[HoldW-1-:PairW];
  assign held_diff = hold_q[PairW-1:0];

  // STAGE 2: SCALE BY 1/sqrt(2)
  // 46341 = 2^15 + 2^13 + 2^12 + 2^10 + 2^8 + 2^2 + 2^0
  function automatic logic signed [ProdW-1:0] times_inv_sqrt2(logic signed [PairW-1:0] value);
    logic signed [ProdW-1:0] wide;
    wide = ProdW'(value);
    return (wide <<< 15) + (wide <<< 13) + (wide <<< 12) + (wide <<< 10) + (wide <<< 8)
        + (wide <<< 2) + wide;
  endfunction

  localparam logic signed [ProdW-1:0] Half = ProdW'(1) <<< (INV_SQRT2_FRAC - 1);

  logic signed [ProdW-1:0] scaled_re;
  logic signed [ProdW-1:0] scaled_im;
  core_t                   result;

  assign scaled_re = (times_inv_sqrt2(held_sum) + Half) >>> INV_SQRT2_FRAC;
  assign scaled_im = (times_inv_sqrt2(held_diff) + Half) >>> INV_SQRT2_FRAC;

  always_comb begin
    result = held_turned;
    if (by_w8_q) begin
      result.re = scaled_re[ CoreW-1:0];
      result.im = scaled_im[ CoreW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_o <= '0;
    end else begin
      pos_o <= pos_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= result;
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(pos_known, pos_o)

  logic unused_scaled;
  assign unused_scaled = ^{scaled_re[ProdW-1:CoreW], scaled_im[ProdW-1:CoreW]};

endmodule

// General twiddle multiplier of the core, three real products per point.
`include "abt_assert.svh"

module abt_xform_twiddle
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
#(
    parameter type core_t = core_cplx_t  // core word
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [5:0] pos_i,
    input  core_t            data_i,
    output logic       [5:0] pos_o,
    output core_t            data_o
);

  localparam int unsigned CoreW = $bits(core_t) / 2;

  localparam int unsigned SumW = CoreW + 1;
  localparam int unsigned ProdW = SumW + TW_W;

  // STAGE 1: TABLE AND PRE-ADD
  // (a + jb)(c + js): re = c(a + b) - b(c + s), im = c(a + b) + a(s - c)
  logic signed [ CoreW-1:0] a_q;
  logic signed [ CoreW-1:0] b_q;
  logic signed [  SumW-1:0] a_plus_b_q;
  logic signed [  TW_W-1:0] c_q;
  logic signed [  TW_W-1:0] c_plus_s_q;
  logic signed [  TW_W-1:0] s_minus_c_q;
  logic        [       5:0] pos1_q;

  always_ff @(posedge clk_i) begin
    a_q         <= data_i.re;
    b_q         <= data_i.im;
    a_plus_b_q  <= SumW'(data_i.re) + SumW'(data_i.im);
    c_q         <= CORE_TW_C[pos_i];
    c_plus_s_q  <= CORE_TW_C_PLUS_S[pos_i];
    s_minus_c_q <= CORE_TW_S_MINUS_C[pos_i];
  end

  // STAGE 2: PRODUCTS
  // Only the product bits that reach the output are kept, with the carry of the rounded
  // low parts, which is 0 to 2. The real part takes it less one.
  localparam int unsigned LowW = TW_FRAC + 2;
  localparam logic [LowW-1:0] LowHalf = LowW'(1) << (TW_FRAC - 1);
  localparam logic [LowW-1:0] LowBias = LowW'(1) << TW_FRAC;

  logic signed [ ProdW-1:0] common;
  logic signed [ ProdW-1:0] b_term;
  logic signed [ ProdW-1:0] a_term;
  logic        [  LowW-1:0] low_re;
  logic        [  LowW-1:0] low_im;
  logic signed [ CoreW-1:0] common_q;
  logic signed [ CoreW-1:0] b_term_q;
  logic signed [ CoreW-1:0] a_term_q;
  logic        [       1:0] carry_re_q;
  logic        [       1:0] carry_im_q;
  logic        [       5:0] pos2_q;

  assign common = ProdW'(c_q) * ProdW'(a_plus_b_q);
  assign b_term = ProdW'(c_plus_s_q) * ProdW'(b_q);
  assign a_term = ProdW'(s_minus_c_q) * ProdW'(a_q);
  assign low_re = LowW'(common[TW_FRAC-1:0]) + LowBias - LowW'(b_term[TW_FRAC-1:0]) + LowHalf;
  assign low_im = LowW'(common[TW_FRAC-1:0]) + LowW'(a_term[TW_FRAC-1:0]) + LowHalf;

  always_ff @(posedge clk_i) begin
    common_q   <= common[TW_FRAC+:CoreW];
    b_term_q   <= b_term[TW_FRAC+:CoreW];
    a_term_q   <= a_term[TW_FRAC+:CoreW];
    carry_re_q <= low_re[TW_FRAC+:2];
    carry_im_q <= low_im[TW_FRAC+:2];
  end

  // STAGE 3: COMBINE
  always_ff @(posedge clk_i) begin
    data_o.re <= common_q - b_term_q + CoreW'(carry_re_q) - CoreW'(1);
    data_o.im <= common_q + a_term_q + CoreW'(carry_im_q);
  end

  // POSITION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos1_q <= '0;
      pos2_q <= '0;
      pos_o  <= '0;
    end else begin
      pos1_q <= pos_i;
      pos2_q <= pos1_q;
      pos_o  <= pos2_q;
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(pos_known, pos_o)

  logic unused_high;
  assign unused_high = ^{common[ProdW-1:TW_FRAC+CoreW], b_term[ProdW-1:TW_FRAC+CoreW],
                         a_term[ProdW-1:TW_FRAC+CoreW], low_re[TW_FRAC-1:0], low_im[TW_FRAC-1:0]};

endmodule

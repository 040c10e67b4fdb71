// General twiddle multiplier of the core, three real products per point.
`include "abt_assert.svh"

module abt_xform_twiddle
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [5:0] pos_i,
    input  core_cplx_t       data_i,
    output logic       [5:0] pos_o,
    output core_cplx_t       data_o
);

  localparam int unsigned SumW = CORE_W + 1;
  localparam int unsigned ProdW = SumW + TW_W;
  localparam logic signed [ProdW-1:0] Half = ProdW'(1) <<< (TW_FRAC - 1);

  // STAGE 1: TABLE AND PRE-ADD
  // (a + jb)(c + js): re = c(a + b) - b(c + s), im = c(a + b) + a(s - c)
  logic signed [CORE_W-1:0] a_q;
  logic signed [CORE_W-1:0] b_q;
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
  logic signed [ProdW-1:0] common_q;
  logic signed [ProdW-1:0] b_term_q;
  logic signed [ProdW-1:0] a_term_q;
  logic        [      5:0] pos2_q;

  always_ff @(posedge clk_i) begin
    common_q <= ProdW'(c_q) * ProdW'(a_plus_b_q);
    b_term_q <= ProdW'(c_plus_s_q) * ProdW'(b_q);
    a_term_q <= ProdW'(s_minus_c_q) * ProdW'(a_q);
  end

  // STAGE 3: COMBINE AND ROUND
  logic signed [ProdW-1:0] re_full;
  logic signed [ProdW-1:0] im_full;

  assign re_full = (common_q - b_term_q + Half) >>> TW_FRAC;
  assign im_full = (common_q + a_term_q + Half) >>> TW_FRAC;

  always_ff @(posedge clk_i) begin
    data_o.re <= re_full[CORE_W-1:0];
    data_o.im <= im_full[CORE_W-1:0];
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
  assign unused_high = ^{re_full[ProdW-1:CORE_W], im_full[ProdW-1:CORE_W]};

endmodule

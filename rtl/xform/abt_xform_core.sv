// 64-point radix-2^3 decimation-in-frequency pipeline, natural order in, bit-reversed out.
`include "abt_assert.svh"

module abt_xform_core
  import abt_pkg::*;
  import abt_xform_pkg::*;
#(
    parameter type core_t = core_cplx_t,  // core word
    parameter int unsigned IN_ZERO_BITS = 0  // low input bits that are always zero
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [5:0] pos_i,
    input  core_t            data_i,
    output logic       [5:0] pos_o,
    output core_t            data_o
);

  // Each stage scales by one half, so the output is the DFT divided by 64. Position k at the
  // output holds bin bitrev6(k).
  logic       [5:0] pos_bf1;
  logic       [5:0] pos_rot1;
  logic       [5:0] pos_bf2;
  logic       [5:0] pos_bf3;
  logic       [5:0] pos_tw;
  logic       [5:0] pos_bf4;
  logic       [5:0] pos_rot2;
  logic       [5:0] pos_bf5;
  core_t            data_bf1;
  core_t            data_rot1;
  core_t            data_bf2;
  core_t            data_bf3;
  core_t            data_tw;
  core_t            data_bf4;
  core_t            data_rot2;
  core_t            data_bf5;

  // FIRST RADIX-8 GROUP
  // The first butterfly halves its sums and differences, so its words keep one zero bit
  // fewer than its input.
  localparam int unsigned LineZeroBits = (IN_ZERO_BITS > 0) ? IN_ZERO_BITS - 1 : 0;

  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY    (32),
      .ROT_J    (1'b0),
      .ZERO_BITS(LineZeroBits)
  ) u_bf1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_i),
      .data_i(data_i),
      .pos_o (pos_bf1),
      .data_o(data_bf1)
  );

  abt_xform_rot8 #(
      .core_t   (core_t),
      .BIT(5)
  ) u_rot1 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_bf1),
      .data_i(data_bf1),
      .pos_o (pos_rot1),
      .data_o(data_rot1)
  );

  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY(16),
      .ROT_J(1'b1)
  ) u_bf2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_rot1),
      .data_i(data_rot1),
      .pos_o (pos_bf2),
      .data_o(data_bf2)
  );

  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY(8),
      .ROT_J(1'b0)
  ) u_bf3 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_bf2),
      .data_i(data_bf2),
      .pos_o (pos_bf3),
      .data_o(data_bf3)
  );

  // GENERAL TWIDDLE
  abt_xform_twiddle #(
      .core_t(core_t)
  ) u_twiddle (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_bf3),
      .data_i(data_bf3),
      .pos_o (pos_tw),
      .data_o(data_tw)
  );

  // SECOND RADIX-8 GROUP
  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY(4),
      .ROT_J(1'b0)
  ) u_bf4 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_tw),
      .data_i(data_tw),
      .pos_o (pos_bf4),
      .data_o(data_bf4)
  );

  abt_xform_rot8 #(
      .core_t   (core_t),
      .BIT(2)
  ) u_rot2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_bf4),
      .data_i(data_bf4),
      .pos_o (pos_rot2),
      .data_o(data_rot2)
  );

  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY(2),
      .ROT_J(1'b1)
  ) u_bf5 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_rot2),
      .data_i(data_rot2),
      .pos_o (pos_bf5),
      .data_o(data_bf5)
  );

  abt_xform_bf #(
      .core_t   (core_t),
      .DELAY(1),
      .ROT_J(1'b0)
  ) u_bf6 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pos_i (pos_bf5),
      .data_i(data_bf5),
      .pos_o (pos_o),
      .data_o(data_o)
  );

endmodule

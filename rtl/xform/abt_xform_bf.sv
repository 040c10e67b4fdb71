// Radix-2 single-path delay feedback butterfly with scaling by one half.
`include "abt_assert.svh"

module abt_xform_bf
  import abt_pkg::*;
  import abt_xform_pkg::*;
#(
    parameter type core_t = core_cplx_t,  // core word
    parameter int unsigned DELAY = 32,
    parameter bit ROT_J = 1'b0,  // -j on outputs with both stage position bits set
    parameter int unsigned ZERO_BITS = 0  // low bits of the line and output that are always zero
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic       [5:0] pos_i,
    input  core_t            data_i,
    output logic       [5:0] pos_o,
    output core_t            data_o
);

  localparam int unsigned CoreW = $bits(core_t) / 2;

  localparam int unsigned Bit = $clog2(DELAY);
  localparam int unsigned SumW = CoreW + 1;

  `ABT_STATIC_ASSERT((DELAY >= 1) && (DELAY <= 32) && ((1 << Bit) == DELAY),
                     "butterfly delay must be a power of two up to 32")

  `ABT_STATIC_ASSERT(ZERO_BITS < CoreW, "the delay line must keep at least one bit",
                     gen_zero_bits_too_many)

  // DELAY LINE
  // With ZERO_BITS low zero bits on the input and one more below them, every word written to
  // the line and every output of a job has ZERO_BITS low zero bits, so they are not stored.
  localparam int unsigned LineW = CoreW - ZERO_BITS;

  typedef struct packed {
    logic signed [LineW-1:0] re;
    logic signed [LineW-1:0] im;
  } line_word_t;

  line_word_t line_q[DELAY];
  line_word_t line_kept;
  core_t line_in;
  core_t line_out;

  assign line_kept.re = LineW'(line_in.re >>> ZERO_BITS);
  assign line_kept.im = LineW'(line_in.im >>> ZERO_BITS);
  assign line_out.re  = CoreW'(line_q[DELAY-1].re) <<< ZERO_BITS;
  assign line_out.im  = CoreW'(line_q[DELAY-1].im) <<< ZERO_BITS;

  always_ff @(posedge clk_i) begin
    line_q[0] <= line_kept;
    for (int i = 1; i < DELAY; i++) begin
      line_q[i] <= line_q[i-1];
    end
  end

  // BUTTERFLY
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  logic signed [SumW-1:0] diff_re;
  logic signed [SumW-1:0] diff_im;
  core_t                  half_sum;
  core_t                  half_diff;

  // Rounding is half up. Both results stay inside CoreW because a partial DFT scaled by
  // 2^-stage never exceeds the input magnitude.
  assign sum_re = SumW'(line_out.re) + SumW'(data_i.re) + SumW'(1);
  assign sum_im = SumW'(line_out.im) + SumW'(data_i.im) + SumW'(1);
  assign diff_re = SumW'(line_out.re) - SumW'(data_i.re) + SumW'(1);
  assign diff_im = SumW'(line_out.im) - SumW'(data_i.im) + SumW'(1);
  assign half_sum.re = sum_re[SumW-1:1];
  assign half_sum.im = sum_im[SumW-1:1];
  assign half_diff.re = diff_re[SumW-1:1];
  assign half_diff.im = diff_im[SumW-1:1];

  logic unused_round;
  assign unused_round = ^{sum_re[0], sum_im[0], diff_re[0], diff_im[0]};

  core_t            stage_out;
  logic       [5:0] stage_pos;

  always_comb begin
    if (pos_i[Bit]) begin
      stage_out = half_sum;
      line_in   = half_diff;
    end else begin
      stage_out = line_out;
      line_in   = data_i;
    end
  end

  assign stage_pos = pos_i - 6'(DELAY);

  // TRIVIAL ROTATION
  core_t rotated;

  if (ROT_J) begin : g_rot_j
    `ABT_STATIC_ASSERT(Bit >= 1, "the -j rotation needs two position bits")
    always_comb begin
      rotated = stage_out;
      if (stage_pos[Bit] && stage_pos[Bit-1]) begin
        rotated.re = stage_out.im;
        rotated.im = -stage_out.re;
      end
    end
  end else begin : g_no_rot
    assign rotated = stage_out;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_o <= '0;
    end else begin
      pos_o <= stage_pos;
    end
  end

  localparam logic signed [ CoreW-1:0] KeptMask = '1 <<< ZERO_BITS;

  always_ff @(posedge clk_i) begin
    data_o.re <= rotated.re & KeptMask;
    data_o.im <= rotated.im & KeptMask;
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(pos_known, pos_o)

  if (ZERO_BITS > 0) begin : g_zero_assert
    localparam logic [ CoreW-1:0] InputMask = ~('1 << (ZERO_BITS + 1));

    `ABT_ASSERT(input_low_zero, ((data_i.re | data_i.im) & InputMask) == '0)
  end

endmodule

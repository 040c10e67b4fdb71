// Gradient lanes of the coefficient update: step shifts, conj(X) * E and the rounded step.
`include "abt_assert.svh"

module abt_update_grad
  import abt_pkg::*;
  import abt_canc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sweep_stage_t grad_stage_i,
    input logic shift_first_i,  // first slot a stage after grad_stage_i
    input logic delay_short_i,  // 2.5G update delay
    input logic [NUM_GRAD_LANES-1:0] grad_second_i,
    input logic [NUM_GRAD_LANES-1:0] grad_enable_i,
    input logic [NUM_GRAD_LANES-1:0] grad_echo_i,  // the lane adapts an echo partition
    input logic [4:0] mu_echo_i,
    input logic [4:0] mu_next_i,
    input logic [NUM_PAIRS-1:0][XF_EXP_W-1:0] serr_exp_i,
    input serr_cplx_t [NUM_PAIRS-1:0] serr_i,
    input fdl_word_t fdl_rd_i,
    input fdl_exp_t fdl_exp_i,
    output logic signed [NUM_GRAD_LANES-1:0][1:0][COEF_W:0] delta_o
);

  // FORMATS
  localparam int unsigned Delay5g = UPDATE_DELAY_5G;  // blocks
  localparam int unsigned Delay2g5 = UPDATE_DELAY_2G5;
  localparam int unsigned Lanes = NUM_GRAD_LANES;
  localparam int unsigned LanesPerPair = GRAD_LANES_PER_PAIR;
  localparam int unsigned GradProdW = SPEC_W + SERR_W + 1;
  localparam int unsigned GradSumW = GradProdW + 1;  // sum of two products
  localparam int unsigned DeltaW = COEF_W + 1;
  localparam int unsigned ShiftW = 5;
  localparam int signed ShiftBias = 6;  // scaled error and power formats folded into the step

  typedef logic signed [XF_EXP_W-1:0] exp_t;

  // GRADIENT STEP SHIFTS
  logic [Lanes-1:0][ShiftW-1:0] shift_next_q;
  logic [Lanes-1:0][ShiftW-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    if (shift_first_i) begin
      shift_q <= shift_next_q;
    end
  end

  // GRADIENT LANES
  logic signed [Lanes-1:0][1:0][DeltaW-1:0] delta_q;

  // round(value / 2^shift), half up, saturated. The value is shifted in half steps and the
  // last half is added after the saturation test, so no rounding constant meets the post-adder.
  function automatic logic signed [DeltaW-1:0] delta_round(logic signed [GradSumW-1:0] value,
                                                           logic [ShiftW-1:0] shift);
    logic signed [  GradSumW:0] halves;
    logic signed [GradSumW-1:0] shifted;
    halves  = ((GradSumW + 1)'(value) <<< 1) >>> shift;
    shifted = GradSumW'(halves >>> 1);
    if (shifted >= GradSumW'((1 <<< (DeltaW - 1)) - 1)) begin
      return DeltaW'((1 <<< (DeltaW - 1)) - 1);
    end
    if (shifted < -GradSumW'(1 <<< (DeltaW - 1))) begin
      return DeltaW'(1 <<< (DeltaW - 1));
    end
    return DeltaW'(shifted) + DeltaW'(halves[0]);
  endfunction

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar lane = 0; lane < LanesPerPair; lane++) begin : g_lane
      localparam int unsigned Index = pair * LanesPerPair + lane;
      localparam int unsigned PartA = grad_lane_part(lane, 1'b0);
      localparam int unsigned PartB = grad_lane_part(lane, 1'b1);

      spec_cplx_t                  spec;
      serr_cplx_t                  err;
      logic signed [   SERR_W-1:0] err_re_q;
      logic signed [     SPEC_W:0] spec_diff_q;
      logic signed [   SPEC_W-1:0] spec_im_q;
      logic signed [     SERR_W:0] err_sum_q;
      logic signed [   SPEC_W-1:0] spec_re_q;
      logic signed [     SERR_W:0] err_diff_q;
      logic signed [GradProdW-1:0] prod1_q;
      logic signed [GradProdW-1:0] prod2_q;
      logic signed [GradProdW-1:0] prod3_q;

      localparam int unsigned SourceA = part_source(pair, PartA);
      localparam int unsigned SourceB = part_source(pair, PartB);
      localparam int unsigned TapA5g = part_delay(PartA) + Delay5g;
      localparam int unsigned TapA2g5 = part_delay(PartA) + Delay2g5;
      localparam int unsigned TapB5g = part_delay(PartB) + Delay5g;
      localparam int unsigned TapB2g5 = part_delay(PartB) + Delay2g5;

      spec_cplx_t spec_a;
      spec_cplx_t spec_b;

      assign spec_a = delay_short_i ? fdl_rd_i[SourceA][TapA2g5] : fdl_rd_i[SourceA][TapA5g];
      assign spec_b = delay_short_i ? fdl_rd_i[SourceB][TapB2g5] : fdl_rd_i[SourceB][TapB5g];
      assign spec = grad_second_i[Index] ? spec_b : spec_a;
      assign err = serr_i[pair];

      // shift = mu + 6 - eX - eE, taken with the exponents of the delayed spectrum and the error
      exp_t              spec_exp;
      exp_t              exp_a;
      exp_t              exp_b;
      logic        [4:0] mu;
      logic signed [8:0] shift;

      assign exp_a = delay_short_i ? exp_t'(fdl_exp_i[SourceA][TapA2g5]) :
          exp_t'(fdl_exp_i[SourceA][TapA5g]);
      assign exp_b = delay_short_i ? exp_t'(fdl_exp_i[SourceB][TapB2g5]) :
          exp_t'(fdl_exp_i[SourceB][TapB5g]);
      assign spec_exp = grad_second_i[Index] ? exp_b : exp_a;
      assign mu = grad_echo_i[Index] ? mu_echo_i : mu_next_i;
      assign shift = 9'(mu) + 9'(ShiftBias) - 9'(spec_exp) - 9'(exp_t'(serr_exp_i[pair]));

      always_ff @(posedge clk_i) begin
        if (grad_stage_i.first) begin
          if (shift < 0) begin
            shift_next_q[Index] <= '0;
          end else if (shift > 9'((1 << ShiftW) - 1)) begin
            shift_next_q[Index] <= '1;
          end else begin
            shift_next_q[Index] <= ShiftW'(shift);
          end
        end
      end

      // conj(X) * E. Slot 0 holds the real bins 0 and 64 and takes Xr*Er and Xi*Ei. There the
      // first product is zero and the other two carry Xr*Er and Xi*Ei, so the post-adders
      // need no select.
      always_ff @(posedge clk_i) begin
        if (grad_enable_i[Index] && grad_stage_i.valid) begin
          if (grad_stage_i.slot == '0) begin
            err_re_q    <= '0;
            spec_diff_q <= (SPEC_W + 1)'(spec.re);
            spec_im_q   <= spec.re;
            err_sum_q   <= (SERR_W + 1)'(err.re);
            spec_re_q   <= spec.im;
            err_diff_q  <= (SERR_W + 1)'(err.im);
          end else begin
            err_re_q    <= err.re;
            spec_diff_q <= (SPEC_W + 1)'(spec.re) - (SPEC_W + 1)'(spec.im);
            spec_im_q   <= spec.im;
            err_sum_q   <= (SERR_W + 1)'(err.re) + (SERR_W + 1)'(err.im);
            spec_re_q   <= spec.re;
            err_diff_q  <= (SERR_W + 1)'(err.im) - (SERR_W + 1)'(err.re);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        prod1_q <= GradProdW'(err_re_q * spec_diff_q);
        prod2_q <= GradProdW'(spec_im_q * err_sum_q);
        prod3_q <= GradProdW'(spec_re_q * err_diff_q);
      end

      always_ff @(posedge clk_i) begin
        delta_q[Index][0] <= delta_round(GradSumW'(prod1_q) + GradSumW'(prod2_q), shift_q[Index]);
        delta_q[Index][1] <= delta_round(GradSumW'(prod1_q) + GradSumW'(prod3_q), shift_q[Index]);
      end

    end
  end

  assign delta_o = delta_q;

  logic unused;
  assign unused = ^{grad_stage_i.last, grad_stage_i.epoch};

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(enable_known, {shift_first_i, grad_enable_i, grad_second_i, grad_echo_i})
  for (genvar index = 0; index < Lanes; index++) begin : g_assert
    `ABT_ASSERT_IMPLY(shift_known, shift_first_i && grad_enable_i[index], !$isunknown(
                      shift_next_q[index]))
  end

endmodule

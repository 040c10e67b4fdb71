// Feed-forward equalizer of one pair with decimated LMS.
module abt_rxeq_ffe
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
#(
    parameter int unsigned LMS_OFFSET = STAGE_OUT  // line position of x(n) when e(n) arrives
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       adv_i,
    input  logic signed [ EQ_IN_W-1:0]                 x_i,
    output logic signed [ FFE_Y_W-1:0]                 y_o,
    output logic signed [ FFE_X_W-1:0]                 main_o,
    output logic signed [ EQ_IN_W-1:0]                 start_o,  // x(n - STAGE_DEC - ID_PRE)
    input  logic                                       init_i,
    input  logic                                       load_i,
    input  logic        [FFE_TAPS-1:0][FFE_COEF_W-1:0] load_taps_i,
    input  logic                                       adapt_i,
    input  logic                                       pin_main_i,
    input  logic                                       pin_negative_i,  // the pin is -1.0
    input  logic        [         4:0]                 mu_i,
    input  logic signed [   ERR_W-1:0]                 err_i,
    output logic        [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps_o
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int unsigned LineLen = FFE_TAPS + LMS_OFFSET;
  localparam int unsigned AccExtra = FFE_ACC_W - FFE_COEF_W;
  localparam int unsigned AccFrac = FFE_COEF_FRAC + AccExtra;
  localparam int unsigned XFrac = FFE_X_W - (EQ_IN_W - EQ_FRAC);
  localparam int unsigned CFrac = FFE_C_W - (FFE_COEF_W - FFE_COEF_FRAC);
  localparam int unsigned ProdW = FFE_X_W + FFE_C_W;
  localparam int unsigned TermFrac = 14;
  localparam int unsigned ProdDrop = XFrac + CFrac - TermFrac;
  localparam int unsigned PairW = ProdW + 1;
  localparam int unsigned Sum1W = PairW - ProdDrop;  // s8.14
  localparam int unsigned Sum2W = Sum1W + 2;
  localparam int unsigned SumW = Sum2W + 2;
  localparam int unsigned YDrop = TermFrac - FFE_Y_FRAC - FFE_GAIN_SHIFT;
  localparam int unsigned RoundW = SumW - YDrop;
  localparam int unsigned ErrLmsW = 12;  // s1.10
  localparam int unsigned XLmsW = 13;  // s5.7
  localparam int unsigned GradW = ErrLmsW + XLmsW;
  localparam int unsigned GradFrac = 10 + 7;
  localparam int unsigned ShiftW = GradW + AccFrac - GradFrac;  // step before clipping
  localparam int unsigned StepW = FFE_ACC_W + 1;
  localparam int unsigned UpdW = StepW + 1;
  localparam int unsigned Lanes = FFE_TAPS / LMS_PHASES;
  localparam int unsigned PhaseW = $clog2(LMS_PHASES);

  localparam logic signed [FFE_ACC_W-1:0] AccUnit = FFE_ACC_W'(1) <<< AccFrac;
  localparam logic signed [SumW-1:0] YHalf = SumW'(1) <<< (YDrop - 1);
  localparam logic signed [RoundW-1:0] YMax = RoundW'(2 ** (FFE_Y_W - 1) - 1);
  localparam logic signed [RoundW-1:0] YMin = -RoundW'(2 ** (FFE_Y_W - 1));
  localparam logic signed [ERR_W-1:0] ErrMax = ERR_W'(2 ** (ErrLmsW - 1) - 1) <<< 1;
  localparam logic signed [ERR_W-1:0] ErrMin = -(ERR_W'(2 ** (ErrLmsW - 1)) <<< 1);
  localparam logic signed [UpdW-1:0] AccMax = UpdW'(2 ** (FFE_ACC_W - 1) - 1);
  localparam logic signed [UpdW-1:0] AccMin = -UpdW'(2 ** (FFE_ACC_W - 1));
  localparam logic signed [ShiftW-1:0] StepMax = ShiftW'(2 ** (StepW - 1) - 1);
  localparam logic signed [ShiftW-1:0] StepMin = -ShiftW'(2 ** (StepW - 1));

  // PIPELINE CLOCK
  // Every pipeline register moves once a symbol, so the symbol advance gates
  // the clock instead of an enable on each flop.
  logic clk_pipe;

  abt_clk_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (adv_i),
      .test_en_i(1'b0),
      .clk_o    (clk_pipe)
  );

  // DELAY LINE
  logic signed [FFE_X_W-1:0] line_q[LineLen];  // top bits of the sample

  always_ff @(posedge clk_pipe) begin
    line_q[0] <= x_i[EQ_IN_W-1-:FFE_X_W];
    for (int i = 1; i < LineLen; i++) begin
      line_q[i] <= line_q[i-1];
    end
  end

  // The main-cursor sample of the symbol whose slicer outputs leave now
  assign main_o = line_q[FFE_MAIN+STAGE_OUT];

  // START SAMPLE
  // The identification of the start meets each decision with the sample ID_PRE advances
  // older than the decision's own, which the line holds. Only the input bits under the
  // filter's sample are delayed here, so the start needs no delay line of its own.
  localparam int unsigned StartLag = STAGE_DEC + ID_PRE;
  localparam int unsigned LowW = EQ_IN_W - FFE_X_W;

  logic [LowW-1:0] low_q[StartLag+1];

  always_ff @(posedge clk_pipe) begin
    low_q[0] <= x_i[LowW-1:0];
    for (int i = 1; i <= StartLag; i++) begin
      low_q[i] <= low_q[i-1];
    end
  end

  assign start_o = {line_q[StartLag], low_q[StartLag]};

  // FILTER PRODUCTS
  // The filter takes the top bits of the sample and of the tap, and the full
  // tap stays in the LMS accumulator. Two products are summed in the cycle
  // they are formed, in one carry-save tree with the multipliers.
  logic signed [FFE_ACC_W-1:0] acc_q[FFE_TAPS];
  logic signed [FFE_COEF_W-1:0] coef[FFE_TAPS];
  logic signed [FFE_X_W-1:0] x_filter[FFE_TAPS];
  logic signed [FFE_C_W-1:0] c_filter[FFE_TAPS];
  logic signed [PairW-1:0] pair_sum[16];

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_tap_in
    assign coef[k]     = acc_q[k][FFE_ACC_W-1-:FFE_COEF_W];
    assign taps_o[k]   = coef[k];
    assign x_filter[k] = line_q[k];
    assign c_filter[k] = coef[k][FFE_COEF_W-1-:FFE_C_W];
  end

  for (genvar i = 0; i < 16; i++) begin : g_pair_sum
    assign pair_sum[i] = PairW'(x_filter[2*i] * c_filter[2*i])
        + PairW'(x_filter[2*i+1] * c_filter[2*i+1]);
  end

  // ADDER TREE
  logic signed [Sum1W-1:0] sum1_q[16];
  logic signed [Sum2W-1:0] sum2_q[ 4];

  always_ff @(posedge clk_pipe) begin
    for (int i = 0; i < 16; i++) begin
      sum1_q[i] <= pair_sum[i][PairW-1:ProdDrop];
    end
    for (int i = 0; i < 4; i++) begin
      sum2_q[i] <= Sum2W'(sum1_q[4*i]) + Sum2W'(sum1_q[4*i+1]) + Sum2W'(sum1_q[4*i+2])
          + Sum2W'(sum1_q[4*i+3]);
    end
  end

  // OUTPUT ROUNDING
  logic signed [ RoundW-1:0] y_round;
  logic signed [FFE_Y_W-1:0] y_sat;
  logic signed [FFE_Y_W-1:0] y_q;

  assign y_round = RoundW'((SumW'(sum2_q[0]) + SumW'(sum2_q[1]) + SumW'(sum2_q[2]) + SumW'(sum2_q[3])
      + YHalf) >>> YDrop);

  always_comb begin
    if (y_round > YMax) y_sat = {1'b0, {(FFE_Y_W - 1) {1'b1}}};
    else if (y_round < YMin) y_sat = {1'b1, {(FFE_Y_W - 1) {1'b0}}};
    else y_sat = y_round[FFE_Y_W-1:0];
  end

  always_ff @(posedge clk_pipe) begin
    y_q <= y_sat;
  end

  assign y_o = y_q;

  // LMS GRADIENT
  logic [PhaseW-1:0] phase_q;
  logic signed [ErrLmsW-1:0] err_clip;
  logic signed [XLmsW-1:0] x_sel_q[Lanes];
  logic signed [GradW-1:0] grad_q[Lanes];
  logic [PhaseW-1:0] grad_phase_q;
  logic grad_valid_q;

  always_comb begin
    if (err_i > ErrMax) err_clip = {1'b0, {(ErrLmsW - 1) {1'b1}}};
    else if (err_i < ErrMin) err_clip = {1'b1, {(ErrLmsW - 1) {1'b0}}};
    else err_clip = err_i[ErrLmsW:1];
  end

  // The gradient samples are picked a symbol ahead, from one line position earlier and for the
  // next phase, so the phase select stays off the gradient multipliers.
  logic [PhaseW-1:0] phase_next;

  assign phase_next = phase_q + 1'b1;

  always_ff @(posedge clk_pipe) begin
    for (int i = 0; i < Lanes; i++) begin
      x_sel_q[i] <= line_q[LMS_OFFSET-1+Lanes*phase_next+i][FFE_X_W-1-:XLmsW];
    end
  end

  always_ff @(posedge clk_pipe or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      grad_valid_q <= 1'b0;
      grad_phase_q <= '0;
    end else begin
      phase_q      <= phase_q + 1'b1;
      grad_valid_q <= adapt_i;
      grad_phase_q <= phase_q;
    end
  end

  always_ff @(posedge clk_pipe) begin
    for (int i = 0; i < Lanes; i++) begin
      grad_q[i] <= err_clip * x_sel_q[i];
    end
  end

  // LMS STEP
  // A step as large as the whole span of a tap takes every tap to its limit, as any larger
  // step does, so steps are clipped to that span and the tap adders stay narrow.
  logic signed [ShiftW-1:0] shifted[Lanes];
  logic signed [StepW-1:0] step_q[Lanes];
  logic [PhaseW-1:0] step_phase_q;
  logic step_valid_q;

  always_ff @(posedge clk_pipe or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_phase_q <= '0;
    end else begin
      step_valid_q <= grad_valid_q & adapt_i;
      step_phase_q <= grad_phase_q;
    end
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      shifted[i] = (ShiftW'(grad_q[i]) <<< (AccFrac - GradFrac)) >>> mu_i;
    end
  end

  always_ff @(posedge clk_pipe) begin
    for (int i = 0; i < Lanes; i++) begin
      if (shifted[i] > StepMax) step_q[i] <= StepMax[StepW-1:0];
      else if (shifted[i] < StepMin) step_q[i] <= StepMin[StepW-1:0];
      else step_q[i] <= shifted[i][StepW-1:0];
    end
  end

  // COEFFICIENTS
  // Each LMS phase group has its own clock gate, opened for its update, a
  // snapshot load or initialization.
  for (genvar g = 0; g < LMS_PHASES; g++) begin : g_group
    logic clk_group;
    logic group_en;

    assign group_en = init_i || load_i
        || (adv_i && step_valid_q && adapt_i && (step_phase_q == PhaseW'(g)));

    abt_clk_gate u_group_gate (
        .clk_i    (clk_i),
        .en_i     (group_en),
        .test_en_i(1'b0),
        .clk_o    (clk_group)
    );

    for (genvar i = 0; i < Lanes; i++) begin : g_tap
      localparam int unsigned K = Lanes * g + i;
      localparam logic signed [FFE_ACC_W-1:0] InitValue = (K == FFE_MAIN) ? AccUnit : '0;

      logic signed [FFE_ACC_W-1:0] tap_q;
      logic signed [FFE_ACC_W-1:0] init_value;
      logic signed [UpdW-1:0] upd;
      logic hold;

      // A main tap pinned on a pair whose cable swaps its wires starts at -1.0. The pin is off
      // in reset, so the reset value stays the unit impulse.
      assign init_value = (K == FFE_MAIN && pin_negative_i) ? -AccUnit : InitValue;
      assign acc_q[K] = tap_q;
      assign upd = UpdW'(tap_q) - UpdW'(step_q[i]);
      assign hold = pin_main_i && (K == FFE_MAIN);

      always_ff @(posedge clk_group or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_q <= InitValue;
        end else if (init_i) begin
          tap_q <= init_value;
        end else if (load_i) begin
          tap_q <= {load_taps_i[K], {AccExtra{1'b0}}};
        end else if (!hold) begin
          if (upd > AccMax) tap_q <= AccMax[FFE_ACC_W-1:0];
          else if (upd < AccMin) tap_q <= AccMin[FFE_ACC_W-1:0];
          else tap_q <= upd[FFE_ACC_W-1:0];
        end
      end
    end
  end

  // ASSERTIONS
  `ABT_STATIC_ASSERT((FFE_TAPS % LMS_PHASES == 0) && (FFE_MAIN < FFE_TAPS),
                     "FFE taps must split evenly over the LMS phases")
  `ABT_STATIC_ASSERT(YDrop >= 1, "FFE output scaling leaves no bit to round", g_ydrop_failed)
  `ABT_STATIC_ASSERT(LMS_OFFSET >= 1, "gradient samples are picked one line position early",
                     g_offset_failed)
  `ABT_STATIC_ASSERT(LineLen > StartLag, "the start sample lies beyond the line", g_start_failed)
  `ABT_ASSERT_ONEHOT0(a_one_tap_source, {init_i, load_i})
  `ABT_ASSERT_KNOWN(a_taps_known, taps_o)
  `ABT_ASSERT_IMPLY(a_negative_pin_held, pin_negative_i, pin_main_i)

endmodule

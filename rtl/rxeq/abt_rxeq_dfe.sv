// Training DFE, receiver modulo and slicers of one pair.
module abt_rxeq_dfe
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
#(
    parameter bit TED = 1'b1  // the pair feeds the timing detector
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       adv_i,
    input  logic                                       primed_i,
    input  logic signed [ FFE_Y_W-1:0]                 y_i,
    input  logic                                       init_i,
    input  logic                                       load_i,
    input  logic        [DFE_TAPS-1:0][THP_COEF_W-1:0] load_taps_i,
    input  logic                                       adapt_i,
    input  logic        [         4:0]                 mu_i,
    input  logic                                       mod_fire_i,
    input  logic                                       mod_clear_i,
    output logic                                       mod_active_o,
    output logic signed [  SOFT_W-1:0]                 soft_o,
    output logic        [   PAM_W-1:0]                 code_o,
    output logic signed [   ERR_W-1:0]                 err_o,
    output logic signed [  SOFT_W+2:0]                 ted_sample_o,
    output logic signed [   PAM_W+1:0]                 ted_decision_o,
    output logic                                       decision_o,
    output logic signed [ FFE_Y_W-1:0]                 y_late_o,  // y_i two advances late
    output logic        [DFE_TAPS-1:0][THP_COEF_W-1:0] taps_o
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int unsigned AccExtra = DFE_ACC_W - THP_COEF_W;
  localparam int unsigned AccFrac = THP_COEF_FRAC + AccExtra;
  localparam int unsigned NineW = THP_COEF_W + 4;  // 9*b, s7.10
  localparam int unsigned NineMax = 9 * 2 ** (THP_COEF_W - 1);  // largest |9*b| in LSBs
  localparam int unsigned Lanes = DFE_TAPS / LMS_PHASES;
  localparam int unsigned PhaseW = $clog2(LMS_PHASES);
  localparam int unsigned HistLen = DFE_TAPS + 2;
  localparam int unsigned ShiftW = ERR_W + AccFrac - EQ_FRAC + 1;  // step before clipping
  localparam int unsigned StepW = DFE_ACC_W + 1;
  localparam int unsigned UpdW = StepW + 1;
  localparam int unsigned SoftDrop = FFE_Y_FRAC - SOFT_FRAC;
  localparam int unsigned TedW = SOFT_W + 3;
  localparam int unsigned TedRoundW = FFE_Y_W - SoftDrop + 1;

  localparam logic signed [CAND_W-1:0] YMax = CAND_W'(2 ** (FFE_Y_W - 1) - 1);
  localparam logic signed [CAND_W-1:0] YMin = -CAND_W'(2 ** (FFE_Y_W - 1));
  localparam logic signed [UpdW-1:0] AccMax = UpdW'(2 ** (DFE_ACC_W - 1) - 1);
  localparam logic signed [UpdW-1:0] AccMin = -UpdW'(2 ** (DFE_ACC_W - 1));
  localparam logic signed [ShiftW-1:0] StepMax = ShiftW'(2 ** (StepW - 1) - 1);
  localparam logic signed [ShiftW-1:0] StepMin = -ShiftW'(2 ** (StepW - 1));
  localparam logic signed [FFE_Y_W:0] ErrMax = (FFE_Y_W + 1)'(2 ** (ERR_W - 1) - 1);
  localparam logic signed [FFE_Y_W:0] ErrMin = -(FFE_Y_W + 1)'(2 ** (ERR_W - 1));
  localparam logic signed [TedRoundW-1:0] TedMax = TedRoundW'(2 ** (TedW - 1) - 1);
  localparam logic signed [PAM_W+1:0] DecMax = (PAM_W + 2)'(31);
  localparam logic signed [PAM_W+1:0] DecMin = -(PAM_W + 2)'(31);
  localparam int signed TrainLevel = 9;

  // PIPELINE CLOCK
  logic clk_pipe;

  abt_clk_gate u_pipe_gate (
      .clk_i    (clk_i),
      .en_i     (adv_i),
      .test_en_i(1'b0),
      .clk_o    (clk_pipe)
  );

  // TAPS
  logic signed [DFE_ACC_W-1:0] acc_q[DFE_TAPS];
  logic signed [THP_COEF_W-1:0] coef[DFE_TAPS];
  logic signed [NineW-1:0] nine[DFE_TAPS];  // 9*b(j), the product with a training decision

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_nine
    assign coef[k]   = acc_q[k][DFE_ACC_W-1-:THP_COEF_W];
    assign taps_o[k] = coef[k];
    assign nine[k]   = (NineW'(coef[k]) <<< 3) + NineW'(coef[k]);
  end

  // MODE
  logic mod_q;
  logic mod_now;

  assign mod_now      = mod_q | mod_fire_i;
  assign mod_active_o = mod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_q <= 1'b0;
    end else if (mod_clear_i) begin
      mod_q <= 1'b0;
    end else if (adv_i && mod_fire_i) begin
      mod_q <= 1'b1;
    end
  end

  // FEEDBACK PARTIAL SUMS
  // fb[j] holds taps j+1 .. 24 of the feedback for the symbol two ahead of
  // the decision, so the loop through the decision is one mux.
  logic dec_q;  // last training decision, 1 for +9
  logic signed [DFE_SUM_W-1:0] fb[2:DFE_TAPS];

  assign fb[DFE_TAPS] = '0;

  // No reset: with the decision held at -9 during priming, the chain is
  // rebuilt from known values within DFE_TAPS advances.
  // Each register is only as wide as its own terms need, at most 72 levels each.
  for (genvar j = 2; j < DFE_TAPS; j++) begin : g_fb
    localparam int unsigned SumW = $clog2(NineMax * (DFE_TAPS - j) + 1) + 1;

    logic signed [SumW-1:0] fb_q;

    always_ff @(posedge clk_pipe) begin
      fb_q <= dec_q ? SumW'(fb[j+1]) + SumW'(nine[j]) : SumW'(fb[j+1]) - SumW'(nine[j]);
    end

    assign fb[j] = DFE_SUM_W'(fb_q);
  end

  // STAGE 1, FIRST-TAP PRESUBTRACTION
  logic signed [ CAND_W-1:0] pre_pos_q;  // assumes a(n-1) = +9
  logic signed [ CAND_W-1:0] pre_neg_q;
  logic signed [FFE_Y_W-1:0] y_d1_q;

  always_ff @(posedge clk_pipe) begin
    pre_pos_q <= CAND_W'(y_i) - (CAND_W'(nine[0]) <<< 1);
    pre_neg_q <= CAND_W'(y_i) + (CAND_W'(nine[0]) <<< 1);
    y_d1_q    <= y_i;
  end

  // STAGE 2, CANDIDATES
  logic signed [NineW:0] second;
  logic signed [CAND_W-1:0] tail;
  logic signed [CAND_W-1:0] cand_pos;
  logic signed [CAND_W-1:0] cand_neg;
  logic signed [FFE_Y_W-1:0] cand_pos_q;
  logic signed [FFE_Y_W-1:0] cand_neg_q;
  logic signed [FFE_Y_W-1:0] y_d2_q;

  assign second   = dec_q ? (NineW + 1)'(nine[1]) : -(NineW + 1)'(nine[1]);
  assign tail     = (CAND_W'(second) + CAND_W'(fb[2])) <<< 1;
  assign cand_pos = pre_pos_q - tail;
  assign cand_neg = pre_neg_q - tail;

  always_ff @(posedge clk_pipe) begin
    cand_pos_q <= sat_y(cand_pos);
    cand_neg_q <= sat_y(cand_neg);
    y_d2_q     <= y_d1_q;
  end

  assign y_late_o = y_d2_q;

  function automatic logic signed [FFE_Y_W-1:0] sat_y(input logic signed [CAND_W-1:0] v);
    if (v > YMax) return YMax[FFE_Y_W-1:0];
    if (v < YMin) return YMin[FFE_Y_W-1:0];
    return v[FFE_Y_W-1:0];
  endfunction

  // STAGE 3, DECISION
  // Until the pipeline holds real samples the decision is forced to -9, so no
  // unknown value can circulate in the feedback loop.
  logic signed [FFE_Y_W-1:0] z_sel;
  logic signed [FFE_Y_W-1:0] z_q;
  logic dec_next;
  logic sym_mod_q;

  assign z_sel    = mod_now ? y_d2_q : (dec_q ? cand_pos_q : cand_neg_q);
  assign dec_next = primed_i && !z_sel[FFE_Y_W-1];

  always_ff @(posedge clk_pipe or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q     <= 1'b0;
      sym_mod_q <= 1'b0;
    end else begin
      dec_q     <= dec_next;
      sym_mod_q <= mod_now;
    end
  end

  always_ff @(posedge clk_pipe) begin
    z_q <= z_sel;
  end

  assign decision_o = dec_q;

  // SLICERS
  logic signed [EQ_W-1:0] wrapped;
  logic [PAM_W-1:0] code_pam16;
  logic signed [PAM_W+1:0] level;
  logic signed [FFE_Y_W:0] diff;
  logic signed [ERR_W-1:0] err;
  logic signed [3:0] wraps;
  logic signed [8:0] unwrapped_full;
  logic signed [PAM_W+1:0] unwrapped;
  logic signed [TedRoundW-1:0] ted_round;

  assign wrapped = z_q[EQ_W-1:0];
  assign code_pam16 = {~wrapped[EQ_W-1], wrapped[EQ_W-2-:PAM_W-1]};
  assign level      = sym_mod_q ? ((PAM_W + 2)'(code_pam16) <<< 1) - 6'sd15
                                : (dec_q ? 6'(TrainLevel) : -6'(TrainLevel));

  always_comb begin
    if (sym_mod_q) begin
      diff = (FFE_Y_W + 1)'(wrapped) - ((FFE_Y_W + 1)'(level) <<< FFE_Y_FRAC);
    end else begin
      diff = (FFE_Y_W + 1)'(z_q) - ((FFE_Y_W + 1)'(level) <<< FFE_Y_FRAC);
    end
    if (diff > ErrMax) err = ErrMax[ERR_W-1:0];
    else if (diff < ErrMin) err = ErrMin[ERR_W-1:0];
    else err = diff[ERR_W-1:0];
  end

  // The unwrapped decision adds back the multiple of 32 that the wrap removed
  assign wraps = 4'($signed(z_q[FFE_Y_W-1:EQ_W])) + $signed({3'b000, z_q[EQ_W-1]});
  assign unwrapped_full = 9'(level) + (9'(wraps) <<< 5);

  always_comb begin
    if (!sym_mod_q) unwrapped = level;
    else if (unwrapped_full > 9'(DecMax)) unwrapped = DecMax;
    else if (unwrapped_full < 9'(DecMin)) unwrapped = DecMin;
    else unwrapped = unwrapped_full[PAM_W+1:0];
  end

  assign ted_round = TedRoundW'(((FFE_Y_W + 1)'(z_q) + (FFE_Y_W + 1)'(2 ** (SoftDrop - 1)))
      >>> SoftDrop);

  // A saturated decision moves its sample by the same whole number of levels,
  // so the detector still sees level plus slicer error. The products of the
  // two clipped levels then cancel in y(n) d(n-1) - y(n-1) d(n), and the large
  // unwrapped values of a long channel cannot bias the timing loop.
  logic dec_clipped;
  logic signed [8:0] excess;
  logic signed [TedW-1:0] ted_clipped;
  logic signed [TedW-1:0] ted_next;

  assign dec_clipped = sym_mod_q && (unwrapped_full > 9'(DecMax) || unwrapped_full < 9'(DecMin));
  assign excess      = unwrapped_full - 9'(unwrapped);
  assign ted_clipped = TedW'(ted_round) - (TedW'(excess) <<< SOFT_FRAC);

  always_comb begin
    if (dec_clipped) ted_next = ted_clipped;
    else if (ted_round > TedMax) ted_next = TedMax[TedW-1:0];
    else ted_next = ted_round[TedW-1:0];
  end

  // STAGE 4, OUTPUTS
  always_ff @(posedge clk_pipe) begin
    soft_o <= SOFT_W'((EQ_W'(wrapped) + EQ_W'(2 ** (SoftDrop - 1))) >>> SoftDrop);
    code_o <= sym_mod_q ? code_pam16 : (dec_q ? TRAIN_CODE_HI : TRAIN_CODE_LO);
    err_o  <= err;
  end

  // Synthesis kept these registers in every pair although only pair A's are read, so the
  // other pairs leave them out.
  if (TED) begin : g_ted
    always_ff @(posedge clk_pipe) begin
      ted_sample_o   <= ted_next;
      ted_decision_o <= unwrapped;
    end
  end else begin : g_no_ted
    logic unused;

    assign ted_sample_o   = '0;
    assign ted_decision_o = '0;
    assign unused         = ^{ted_next, unwrapped};
  end

  // DFE LMS
  // The error of symbol n arrives one advance after the outputs, when
  // hist[i] holds the decision of symbol n + 1 - i. Steps are clipped to
  // the span of a tap, which takes every tap to its limit as a larger step does.
  logic [HistLen-1:1] hist_q;
  logic [HistLen-1:0] hist;
  logic [PhaseW-1:0] phase_q;
  logic signed [ShiftW-1:0] shifted[Lanes];
  logic signed [StepW-1:0] step_q[Lanes];
  logic [PhaseW-1:0] step_phase_q;
  logic step_valid_q;
  logic signed [ShiftW-1:0] grad;

  assign grad = ShiftW'(err_o) <<< (AccFrac - EQ_FRAC);

  always_ff @(posedge clk_pipe or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      step_phase_q <= '0;
      step_valid_q <= 1'b0;
    end else begin
      phase_q      <= phase_q + 1'b1;
      step_phase_q <= phase_q;
      step_valid_q <= adapt_i;
    end
  end

  // No reset: the LMS waits for priming, which refills the history many times over.
  always_ff @(posedge clk_pipe) begin
    hist_q <= hist[HistLen-2:0];
  end

  assign hist = {hist_q, dec_q};

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      shifted[i] = (hist[Lanes*phase_q+i+2] ? grad : -grad) >>> mu_i;
    end
  end

  always_ff @(posedge clk_pipe) begin
    for (int i = 0; i < Lanes; i++) begin
      if (shifted[i] > StepMax) step_q[i] <= StepMax[StepW-1:0];
      else if (shifted[i] < StepMin) step_q[i] <= StepMin[StepW-1:0];
      else step_q[i] <= shifted[i][StepW-1:0];
    end
  end

  // TAP UPDATE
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

      logic signed [DFE_ACC_W-1:0] tap_q;
      logic signed [UpdW-1:0] upd;

      assign acc_q[K] = tap_q;

      assign upd = UpdW'(tap_q) + UpdW'(step_q[i]);

      always_ff @(posedge clk_group or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_q <= '0;
        end else if (init_i) begin
          tap_q <= '0;
        end else if (load_i) begin
          tap_q <= {load_taps_i[K], {AccExtra{1'b0}}};
        end else if (upd > AccMax) begin
          tap_q <= AccMax[DFE_ACC_W-1:0];
        end else if (upd < AccMin) begin
          tap_q <= AccMin[DFE_ACC_W-1:0];
        end else begin
          tap_q <= upd[DFE_ACC_W-1:0];
        end
      end
    end
  end

  // ASSERTIONS
  `ABT_STATIC_ASSERT(DFE_TAPS % LMS_PHASES == 0, "DFE taps must split evenly over the LMS phases")
  `ABT_STATIC_ASSERT($clog2(NineMax * (DFE_TAPS - 2) + 1) + 1 <= DFE_SUM_W,
                     "the feedback sum would wrap", g_sum_failed)
  `ABT_ASSERT_KNOWN(a_taps_known, taps_o)
  `ABT_ASSERT_KNOWN(a_mode_known, mod_q)
  `ABT_ASSERT_ONEHOT0(a_one_tap_source, {init_i, load_i})
  `ABT_ASSERT_IMPLY(a_modulo_error_bounded, sym_mod_q && !$isunknown(z_q),
                    (err >= -(ERR_W'(1) <<< EQ_FRAC)) && (err <= (ERR_W'(1) <<< EQ_FRAC)))

endmodule

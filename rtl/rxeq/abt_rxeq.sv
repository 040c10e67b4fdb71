// Receive equalizer of the four pairs.
module abt_rxeq
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  timebase_t                                                 timebase_i,
    input  ctl_t                                                      ctl_i,
    input  cfg_t                                                      cfg_i,
    input  logic        [NUM_PAIRS-1:0][ EQ_IN_W-1:0]                 eq_i,
    input  logic                                                      eq_valid_i,
    input  logic                                                      rx_precode_i,
    input  logic                                                      rx_strobe_i,
    output logic        [NUM_PAIRS-1:0][  SOFT_W-1:0]                 soft_o,
    output logic        [NUM_PAIRS-1:0][   PAM_W-1:0]                 code_o,
    output logic                                                      sym_valid_o,
    output logic        [NUM_PAIRS-1:0][   ERR_W-1:0]                 slicer_err_o,
    output logic                                                      slicer_err_valid_o,
    output logic signed [   SOFT_W+2:0]                               ted_sample_o,
    output logic signed [    PAM_W+1:0]                               ted_decision_o,
    output logic                                                      ted_valid_o,
    output logic        [NUM_PAIRS-1:0]                               modulo_active_o,
    output logic        [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_o,
    output logic        [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_lt_o,
    output logic        [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_block_o,
    output logic        [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps_o,
    output logic        [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_o,
    input  logic                                                      ffe_load_i,
    input  logic        [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps_i,
    output logic                                                      start_done_o
);

  `include "abt_assert.svh"

  localparam int unsigned PrimeW = $clog2(PRIME_SYMBOLS + 1);
  localparam int unsigned CountW = $clog2(PRECODE_LEAD);  // the count starts below PRECODE_LEAD

  logic adv;

  assign adv = eq_valid_i;

  // PRIMING
  // Data registers are not reset, so outputs, adaptation and MSE wait until
  // the delay line and pipeline hold real samples.
  logic [PrimeW-1:0] prime_q;
  logic primed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prime_q <= '0;
    end else if (adv && !primed) begin
      prime_q <= prime_q + 1'b1;
    end
  end

  assign primed = (prime_q == PrimeW'(PRIME_SYMBOLS));

  // MODE CONTROL
  logic train_state;
  logic early_state;  // before the equalizer phase, when an export is void
  logic init_taps;
  logic listen_kept;  // a slave's entry to AGC, which the taps of LISTEN outlive

  assign init_taps   = (ctl_i.state == ST_IDLE) || ctl_i.pipe_restart;
  assign listen_kept = ctl_i.pipe_restart && (ctl_i.state == ST_AGC) && (ctl_i.role == ROLE_SLAVE);
  assign train_state = !(ctl_i.state inside {ST_EXCHANGE, ST_DATA, ST_RESTORE});
  assign early_state = !(ctl_i.state inside {ST_EQ, ST_EXCHANGE, ST_DATA, ST_RESTORE});

  // The DFE adapts in TIMING too, whenever the FFE does. On a long cable the
  // eye is closed at first, and an FFE trained alone can drift or lock with
  // the polarity inverted.
  logic startup;

  assign startup = (ctl_i.state == ST_TIMING) && ctl_i.ffe_adapt;

  // DESKEW DELAYS
  // Taken at a block boundary, as the deskew unit takes them.
  logic [NUM_PAIRS-1:0][4:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (timebase_i.blk_start) begin
      delay_q <= cfg_i.deskew_delay;
    end
  end

  // PRECODE SWITCH
  // The announcement on strobe j names strobe j + PRECODE_LEAD. Pair p
  // decides that symbol PRECODE_LEAD - deskew delay - pipeline lead advances
  // after the strobe, counting only advances after the announcing cycle.
  // Only the first announcement on a strobe in EXCHANGE is taken, as in the
  // sequencer.
  logic [CountW-1:0] lead;
  logic precode_q;  // rx_precode_i, registered on entry
  logic window_q;  // the cycle of precode_q had a strobe in EXCHANGE
  logic announce;
  logic [NUM_PAIRS-1:0] armed_q;
  logic [NUM_PAIRS-1:0][CountW-1:0] count_q;
  logic [NUM_PAIRS-1:0] fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      precode_q <= 1'b0;
      window_q  <= 1'b0;
    end else begin
      precode_q <= rx_precode_i;
      window_q  <= rx_strobe_i && (ctl_i.state == ST_EXCHANGE);
    end
  end

  assign announce = precode_q && window_q;
  assign lead = CountW'(PRECODE_LEAD - (STAGE_OUT - STAGE_DEC))
      - ((timebase_i.rate == RATE_5G) ? CountW'(STROBE_LAG) : CountW'(STROBE_LAG / 2));

  // The announcement is taken a cycle after it came. An idle counter is loaded in every cycle,
  // so that it holds the count of the announcing cycle, and the advance of the taking cycle is
  // counted as the load is taken.
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_switch
    assign fire[p] = armed_q[p] && adv && (count_q[p] == CountW'(1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[p] <= 1'b0;
        count_q[p] <= '0;
      end else if (train_state) begin
        armed_q[p] <= 1'b0;
      end else if (announce && !armed_q[p] && !modulo_active_o[p]) begin
        armed_q[p] <= 1'b1;
        count_q[p] <= count_q[p] - CountW'(adv);
      end else if (armed_q[p]) begin
        if (adv) begin
          armed_q[p] <= (count_q[p] != CountW'(1));
          count_q[p] <= count_q[p] - 1'b1;
        end
      end else begin
        count_q[p] <= lead - CountW'(delay_q[p]);
      end
    end
  end

  // START INPUT ALIGNMENT
  // The decision of an output comes STAGE_DEC advances after its newest sample enters the FFE,
  // and the start takes the sample ID_PRE advances older than that one with it, from the FFE's
  // delay line. The training signal it takes passes s4.11 far more rarely than 10^-12 per
  // symbol, so only the FFE carries the wider input.
  logic signed [NUM_PAIRS-1:0][EQ_IN_W-1:0] ffe_start;
  logic [NUM_PAIRS-1:0][EQ_W-1:0] start_x;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_start_x
    assign start_x[p] = start_sample(ffe_start[p]);
  end

  // LEAST-SQUARES START
  localparam int unsigned FfeHoldW = $clog2(START_FFE_HOLD + 1);
  localparam int unsigned DfeHoldW = $clog2(START_DFE_HOLD + 1);

  logic start_run;
  logic [NUM_PAIRS-1:0] start_negative;
  logic [NUM_PAIRS-1:0] start_pinned;
  logic [NUM_PAIRS-1:0] pin_negative;  // the pinned main tap is -1.0
  logic [NUM_PAIRS-1:0] restart;  // the pair made its own decisions over a lock window
  logic [NUM_PAIRS-1:0] invert;  // the pair settled with inverted decisions
  logic [NUM_PAIRS-1:0] start_restart;  // the pair's start is owed in full again
  logic [NUM_PAIRS-1:0] start_load;
  logic [NUM_PAIRS-1:0] start_final;
  logic start_done;
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] start_ffe_taps;
  logic [DFE_TAPS-1:0][THP_COEF_W-1:0] start_dfe_taps;
  logic [NUM_PAIRS-1:0] tracking_q;  // last start of the pair loaded, tracking steps until DATA

  assign start_run = (ctl_i.state == ST_EQ) && !cfg_i.lms_only;

  abt_rxeq_start u_start (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (start_run),
      .adv_i         (adv && primed),
      .x_i           (start_x),
      .negative_i    (start_negative),
      .pinned_i      (start_pinned),
      .pin_negative_i(pin_negative),
      .restart_i     (start_restart),
      .load_o        (start_load),
      .ffe_o         (start_ffe_taps),
      .dfe_o         (start_dfe_taps),
      .final_o       (start_final),
      .done_o        (start_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= '0;
    end else if (init_taps || early_state) begin
      tracking_q <= '0;
    end else if (start_run) begin
      tracking_q <= start_final & ~start_restart;
    end
  end

  // A turn restarts the pair's start as well, because a window identified on the inverted
  // decisions gives a negated FFE, whose load would undo the turn.
  assign start_restart = restart | invert;

  // A restart owes the start new passes from the next cycle, so the exit is held in its own cycle.
  assign start_done_o = start_done && !(|start_restart);

  // PAIRS
  logic signed [NUM_PAIRS-1:0][FFE_Y_W-1:0] ffe_y;
  logic signed [NUM_PAIRS-1:0][FFE_X_W-1:0] ffe_main;
  logic signed [NUM_PAIRS-1:0][SOFT_W+2:0] ted_sample;
  logic signed [NUM_PAIRS-1:0][PAM_W+1:0] ted_decision;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps;
  logic signed [NUM_PAIRS-1:0][LOCK_Y_W-1:0] lock_corr;
  logic [NUM_PAIRS-1:0] lock_corr_valid;
  logic export_hold_q;
  logic sym_valid_q;
  logic lock_run;

  // The detector runs in EQ, where the EXCHANGE check would otherwise be the first to see a pair
  // that follows its own decisions.
  assign lock_run = (ctl_i.state == ST_EQ) && primed;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic ffe_adapt;
    logic dfe_adapt;
    logic pin_main;
    logic load;
    logic ffe_load;
    logic init_pair;
    logic keep;
    logic turn;
    logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps;
    logic tracking;
    logic [4:0] mu_ffe;
    logic [4:0] mu_dfe;
    logic [FfeHoldW-1:0] ffe_hold_q;
    logic [DfeHoldW-1:0] dfe_hold_q;
    logic decision;
    logic signed [FFE_Y_W-1:0] y_late;

    // Pair A keeps its main tap while the timing loop runs, so the loop and
    // the FFE cannot trade phase between them. Its start is solved with the
    // main tap held, and the load writes back the live main tap.
    // The pin is -1.0 where the pair's bit of POLARITY.INVERT is set, because the polarity check
    // never turns a pinned pair. The pin is on at the pipeline restart of LISTEN, so the tap
    // takes that value there and at a restart in EQ.
    assign pin_main = (p == 0) && (ctl_i.tim_mode != TIM_OFF);
    assign pin_negative[p] = pin_main && cfg_i.rx_invert[p];

    // A pair that follows its own decisions starts again from the unit impulse, with its start
    // owed in full, because its own decisions would identify nothing but the DFE loop.
    // A slave keeps the taps it trained in LISTEN over its entry to AGC, so that pair A decides
    // the partner's symbols in TIMING, where the timing detector's target needs right decisions.
    // A pair that did not train in LISTEN restarts there instead, because its taps would carry
    // wrong decisions into TIMING. The pinned pair A is always kept, because its restart leaves
    // the detector without right decisions through most of TIMING at 5G. The MSE still holds
    // its LISTEN average in this cycle and clears at its end.
    assign keep = listen_kept && (pin_main || (mse_o[p] < UNTRAINED_MSE_MIN));
    assign init_pair = (init_taps && !keep) || restart[p];
    assign load = start_load[p] && !init_pair;

    // A pair with inverted decisions takes its own FFE taps negated, which turns its decisions.
    // Its DFE taps are already right, because they were learned on the inverted decisions.
    assign turn = invert[p] && !load && !ffe_load_i;
    assign ffe_load = (ffe_load_i || load || turn) && !init_pair;
    assign start_negative[p] = !decision;
    assign start_pinned[p] = pin_main;

    always_comb begin
      ffe_load_taps = load ? start_ffe_taps : ffe_load_taps_i[p];
      if (turn) begin
        for (int k = 0; k < FFE_TAPS; k++) begin
          ffe_load_taps[k] = (ffe_taps_o[p][k] == {1'b1, {(FFE_COEF_W - 1) {1'b0}}})
              ? {1'b0, {(FFE_COEF_W - 1) {1'b1}}} : -ffe_taps_o[p][k];
        end
      end
      if (load && pin_main) ffe_load_taps[FFE_MAIN] = ffe_taps_o[p][FFE_MAIN];
    end

    // LMS HOLD AFTER A START
    // The outputs still in the pipeline were formed with the old taps, so
    // each loop stays off for its LMS delay after a load.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ffe_hold_q <= '0;
        dfe_hold_q <= '0;
      end else if (load || restart[p] || turn) begin
        ffe_hold_q <= FfeHoldW'(START_FFE_HOLD);
        dfe_hold_q <= DfeHoldW'(START_DFE_HOLD);
      end else if (adv) begin
        if (ffe_hold_q != '0) ffe_hold_q <= ffe_hold_q - 1'b1;
        if (dfe_hold_q != '0) dfe_hold_q <= dfe_hold_q - 1'b1;
      end
    end

    // Once its last start has loaded, a pair runs the tracking steps of DATA
    // for the rest of training, because the gradient noise of the EQ gears
    // costs the slowest pair over 1 dB against the solved taps.
    assign tracking = tracking_q[p] && (ctl_i.state inside {ST_EQ, ST_EXCHANGE});
    assign mu_ffe = tracking ? cfg_i.gear[GEAR_FFE].shift_track : ctl_i.mu_ffe;
    assign mu_dfe = tracking ? cfg_i.gear[GEAR_DFE].shift_track : ctl_i.mu_dfe;

    assign ffe_adapt = ctl_i.ffe_adapt && !ctl_i.freeze[p] && primed && (ffe_hold_q == '0);
    assign dfe_adapt = (ctl_i.dfe_adapt || startup) && !ctl_i.freeze[p] && primed
        && !modulo_active_o[p] && !export_hold_q && (dfe_hold_q == '0);

    abt_rxeq_ffe u_ffe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .adv_i         (adv),
        .x_i           (eq_i[p]),
        .y_o           (ffe_y[p]),
        .main_o        (ffe_main[p]),
        .start_o       (ffe_start[p]),
        .init_i        (init_pair),
        .load_i        (ffe_load),
        .load_taps_i   (ffe_load_taps),
        .adapt_i       (ffe_adapt),
        .pin_main_i    (pin_main),
        .pin_negative_i(pin_negative[p]),
        .mu_i          (mu_ffe),
        .err_i         (slicer_err_o[p]),
        .taps_o        (ffe_taps_o[p])
    );

    abt_rxeq_dfe #(
        .TED(p == 0)
    ) u_dfe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .adv_i         (adv),
        .primed_i      (primed),
        .y_i           (ffe_y[p]),
        .init_i        (init_pair),
        .load_i        (load),
        .load_taps_i   (start_dfe_taps),
        .adapt_i       (dfe_adapt),
        .mu_i          (mu_dfe),
        .mod_fire_i    (fire[p]),
        .mod_clear_i   (train_state),
        .mod_active_o  (modulo_active_o[p]),
        .soft_o        (soft_o[p]),
        .code_o        (code_o[p]),
        .err_o         (slicer_err_o[p]),
        .ted_sample_o  (ted_sample[p]),
        .ted_decision_o(ted_decision[p]),
        .decision_o    (decision),
        .y_late_o      (y_late),
        .taps_o        (dfe_taps[p])
    );

    abt_rxeq_lock u_lock (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .run_i       (lock_run),
        .adv_i       (adv),
        .y_i         (y_late),
        .decision_i  (decision),
        .mse_i       (mse_o[p]),
        .taps_i      (ffe_taps_o[p]),
        .pinned_i    (pin_main),
        .inverted_i  (cfg_i.rx_invert[p]),
        .corr_o      (lock_corr[p]),
        .corr_valid_o(lock_corr_valid[p]),
        .lock_o      (restart[p]),
        .invert_o    (invert[p])
    );

    abt_rxeq_mse u_mse (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (sym_valid_q),
        .clear_i    (ctl_i.pipe_restart),
        .err_i      (slicer_err_o[p]),
        .hold_lt_i  (ctl_i.freeze[p]),
        .mse_o      (mse_o[p]),
        .mse_lt_o   (mse_lt_o[p]),
        .mse_block_o(mse_block_o[p])
    );
  end

  // TIMING DETECTOR SAMPLE
  // In training the detector takes pair A's main-cursor sample ahead of the
  // FFE. The FFE zeroes the precursor and the DFE the postcursor of its own
  // output, so a detector behind them has no slope at any phase and the loop
  // drifts with the taps. The pulse ahead of the FFE fixes the phase.
  localparam int unsigned MainFrac = FFE_X_W - (EQ_IN_W - EQ_FRAC);
  localparam int unsigned TedShift = SOFT_FRAC + FFE_GAIN_SHIFT - MainFrac;

  logic signed [SOFT_W+2:0] ted_input;
  logic signed [SOFT_W+2:0] ted_main;

  assign ted_input = (SOFT_W + 3)'($signed(ffe_main[0])) <<< TedShift;

  // Behind a pin of -1.0 the input has the sign opposite to the decisions, so the detector takes
  // it negated, saturating at the top code.
  always_comb begin
    ted_main = ted_input;
    if (pin_negative[0]) begin
      ted_main = (ted_input == {1'b1, {(SOFT_W + 2) {1'b0}}}) ? {1'b0, {(SOFT_W + 2) {1'b1}}}
          : -ted_input;
    end
  end

  `ABT_STATIC_ASSERT(SOFT_FRAC + FFE_GAIN_SHIFT >= MainFrac, "detector sample would lose bits",
                     g_ted_shift_failed)

  // OUTPUT STROBES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_valid_q <= 1'b0;
    end else begin
      sym_valid_q <= adv && primed;
    end
  end

  assign sym_valid_o        = sym_valid_q;
  assign slicer_err_valid_o = sym_valid_q;
  assign ted_valid_o        = sym_valid_q;
  assign ted_sample_o       = modulo_active_o[0] ? ted_sample[0] : ted_main;
  assign ted_decision_o     = ted_decision[0];

  // DFE EXPORT
  // The export freezes the DFE, so the partner's precoder and our own
  // feedback keep the same taps and the FFE settles on that target. The live
  // taps are the exported set until training starts again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      export_hold_q <= 1'b0;
    end else if (ctl_i.dfe_export) begin
      export_hold_q <= 1'b1;
    end else if (early_state) begin
      export_hold_q <= 1'b0;
    end
  end

  assign dfe_taps_o = dfe_taps;

  // UNUSED
  // Only pair A feeds the timing loop, and the structs are shared by every unit.
  logic unused;
  assign unused = ^{timebase_i, ctl_i, cfg_i, ted_sample[NUM_PAIRS-1:1], ted_decision[NUM_PAIRS-1:1],
      ffe_main[NUM_PAIRS-1:1], lock_corr, lock_corr_valid};

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_valid_known, {sym_valid_o, modulo_active_o, armed_q})
  `ABT_ASSERT_IMPLY(a_fire_only_armed, |fire, adv)
  `ABT_ASSERT_IMPLY(a_output_data_known, sym_valid_o, !$isunknown({soft_o, code_o, slicer_err_o}))
  `ABT_ASSERT_IMPLY(a_lead_positive, announce, lead > CountW'(31))
  `ABT_ASSERT_IMPLY(a_modulo_sticky, |($past(modulo_active_o) & ~modulo_active_o),
                    $past(train_state))
  `ABT_ASSERT_NEXT(a_export_holds_taps, export_hold_q && !init_taps, $stable(dfe_taps_o))
  `ABT_ASSERT_IMPLY(a_start_only_in_eq, |start_load, start_run)
  `ABT_ASSERT_IMPLY(a_no_start_with_restore, |start_load, !ffe_load_i)
  `ABT_ASSERT_IMPLY(a_restart_only_in_eq, |restart, ctl_i.state == ST_EQ)
  `ABT_ASSERT_IMPLY(a_no_restart_with_restore, |restart, !ffe_load_i)
  `ABT_COVER(c_restart, |restart)
  `ABT_COVER(c_precode_fire, |fire)
  `ABT_COVER(c_startup_dfe, startup && primed && ctl_i.dfe_adapt == 1'b0)

endmodule

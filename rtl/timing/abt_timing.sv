// Mueller-Muller timing recovery loop driving the sampling phase.
module abt_timing
  import abt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  timebase_t                 timebase_i,
    input  ctl_t                      ctl_i,
    input  cfg_t                      cfg_i,
    input  logic signed [ SOFT_W+2:0] ted_sample_i,
    input  logic signed [  PAM_W+1:0] ted_decision_i,
    input  logic                      ted_valid_i,
    input  logic                      ted_train_i,
    output logic        [PHASE_W-1:0] phase_code_o,
    output logic signed [ FREQ_W-1:0] freq_o,
    output logic                      lock_o,
    input  logic                      freq_load_i,
    input  logic signed [ FREQ_W-1:0] freq_load_value_i
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int unsigned SampleW = SOFT_W + 3;  // s7.7
  localparam int unsigned DecW = PAM_W + 2;
  localparam int unsigned ProdW = SampleW + DecW;
  localparam int unsigned TedW = ProdW + 1;
  localparam int unsigned GainBase = 16;  // detector output is scaled by 2^(16 - shift)
  localparam int unsigned TargetShift = 8;  // detector LSBs per unit of cfg_i.ted_target
  localparam int unsigned ScaledW = TedW + GainBase;
  localparam int unsigned PhaseFrac = 20;  // phase and frequency LSB is 2^-20 of a code
  localparam int unsigned PhaseAccW = PHASE_W + PhaseFrac;
  localparam int unsigned IncW = FREQ_W + 2;
  localparam int unsigned LockWindow = 1024;  // symbols per lock measurement
  localparam int unsigned WindowW = $clog2(LockWindow);
  localparam int unsigned LockWindows = 8;  // quiet windows in a row for lock
  localparam int unsigned QuietW = $clog2(LockWindows + 1);
  localparam int unsigned SettleSymbols = 8192;  // proportional path alone
  localparam int unsigned SettleW = $clog2(SettleSymbols + 1);
  localparam int unsigned EstimateShift = 12;  // 4096 symbols in the frequency estimate
  localparam int unsigned EstimateW = FREQ_W + 1 + EstimateShift + 1;
  localparam logic [4:0] AcquireBoost = 5'd1;  // proportional shift less this while acquiring
  localparam int unsigned SearchW = 2;
  localparam logic signed [FREQ_W-1:0] SearchStep = FREQ_W'(107374);  // 100 ppm
  localparam int unsigned LimitWindows = 4;  // lock windows near the limit before a restart
  // 15/16 of the range, 458 ppm at 5G and 229 ppm at 2.5G
  localparam logic signed [FREQ_W-1:0] RunawayFreq = FREQ_W'(15 * 2 ** (FREQ_W - 5));
  localparam int unsigned LimitW = $clog2(LimitWindows);
  localparam logic signed [FREQ_W:0] GuardFreq = (FREQ_W + 1)'(10737);  // 10 ppm at 5G

  localparam logic signed [ScaledW-1:0] StepMax = ScaledW'(2 ** (FREQ_W - 1) - 1);
  localparam logic signed [ScaledW-1:0] StepMin = -ScaledW'(2 ** (FREQ_W - 1) - 1);
  localparam logic signed [FREQ_W+1:0] FreqMax = (FREQ_W + 2)'(2 ** (FREQ_W - 1) - 1);
  localparam logic signed [FREQ_W+1:0] FreqMin = -(FREQ_W + 2)'(2 ** (FREQ_W - 1) - 1);

  // MODE
  logic guard_trip;  // tracking left the frequency it resumed from, which is reloaded
  logic signed [FREQ_W-1:0] guard_freq_q;  // frequency from which tracking resumed
  logic loop_on;
  logic freq_adapt;
  logic prop_on;
  logic settled;
  logic acquire;
  logic runaway;  // the acquisition restarts from the next search candidate
  logic signed [FREQ_W-1:0] search_next;
  logic relisten;  // entry to LISTEN, where a slave acquires as after reset

  // A fallback enters LISTEN with the frequency, lock and settled state of the old link. The
  // partner or its cable may have changed, so the acquisition starts again from zero as after
  // reset, and a stale lock cannot end the new LISTEN.
  assign relisten = ctl_i.pipe_restart && (ctl_i.state == ST_LISTEN);

  // In TIM_HOLD_FREQ the partner is silent, so the detector sees only noise.
  // The phase then advances at the held frequency alone. TIM_PHASE runs the
  // proportional path on the held frequency.
  assign loop_on    = (ctl_i.tim_mode != TIM_OFF);
  assign prop_on    = (ctl_i.tim_mode inside {TIM_ACQUIRE, TIM_TRACK, TIM_PHASE})
      && !ctl_i.freeze[0];
  assign freq_adapt = prop_on && settled && (ctl_i.tim_mode != TIM_PHASE);
  assign acquire    = (ctl_i.tim_mode == TIM_ACQUIRE) && !settled;

  // PHASE FIRST
  // Whenever the detector comes back on, the proportional path runs alone
  // for SettleSymbols before the integrator joins. The detector is decision
  // directed, and the equalizer is still converging at that point. Once the
  // decisions slip a symbol a late sample reads as early, so an integrator
  // wound up on the first phase error slips on and runs to its limit.
  logic [SettleW-1:0] settle_q;

  assign settled = (settle_q == SettleW'(SettleSymbols));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!prop_on || runaway || guard_trip || relisten) begin
      settle_q <= '0;
    end else if (timebase_i.sym_en && !settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // FREQUENCY ESTIMATE
  // An acquisition pulls in over the first half of the phase-first period.
  // Over the second half the phase holds still against the partner, so the
  // mean proportional step is the remaining frequency error. It is added to
  // the frequency as the integrator joins, which then starts near the offset
  // instead of winding up on a phase error of 0.05 UI or more per 100 ppm.
  logic estimating;
  logic estimate_load;
  logic signed [EstimateW-1:0] estimate_q;
  logic signed [EstimateW-1:0] estimate_mean;

  assign estimating    = acquire && prop_on && settle_q[EstimateShift];
  assign estimate_load = estimating && timebase_i.sym_en && (&settle_q[EstimateShift-1:0]);
  assign estimate_mean = estimate_q >>> EstimateShift;

  // DETECTOR INPUTS
  logic signed [SampleW-1:0] sample_q;
  logic signed [SampleW-1:0] sample_prev_q;
  logic signed [DecW-1:0] dec_q;
  logic signed [DecW-1:0] dec_prev_q;
  logic [1:0] fill_q;
  logic in_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q     <= '0;
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= ted_valid_i && (fill_q != 2'd0);
      if (ted_valid_i && fill_q != 2'd2) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ted_valid_i) begin
      sample_q      <= ted_sample_i;
      dec_q         <= ted_decision_i;
      sample_prev_q <= sample_q;
      dec_prev_q    <= dec_q;
    end
  end

  // MUELLER-MULLER PRODUCTS
  logic signed [ProdW-1:0] cross_now_q;  // y(n) a(n-1)
  logic signed [ProdW-1:0] cross_prev_q;  // y(n-1) a(n)
  logic prod_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      cross_now_q  <= sample_q * dec_prev_q;
      cross_prev_q <= sample_prev_q * dec_q;
    end
  end

  // DETECTOR OUTPUT
  // Both steps are rounded to nearest. A floor here biases the integrator by
  // half an LSB a symbol, which the loop then cancels with a phase offset.
  // The detector output is scaled by 2^GainBase before the shift, so only a
  // shift past GainBase rounds, and its half LSB is added here with the
  // difference. The step stage is then a bare shift, and the shift amounts are
  // registered with the rounded values so that both always match.
  logic signed [TedW:0] ted_prop_q;
  logic signed [TedW:0] ted_integ_q;
  logic [4:0] kp_q;
  logic [4:0] ki_q;
  logic ted_valid_q;

  function automatic logic signed [TedW:0] half_step(input logic [4:0] shift);
    if (shift > 5'(GainBase)) begin
      return (TedW + 1)'(1) <<< (shift - 5'(GainBase) - 5'd1);
    end
    return '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ted_valid_q <= 1'b0;
    end else begin
      ted_valid_q <= prod_valid_q;
    end
  end

  // The proportional gain is doubled in the phase-first period of an
  // acquisition, which halves the phase error of an offset while the
  // frequency is held. Doubling it again leaves 17 degrees of margin at 5G.
  logic [4:0] kp_shift;

  assign kp_shift = !acquire ? ctl_i.tim_kp
      : (ctl_i.tim_kp > AcquireBoost) ? ctl_i.tim_kp - AcquireBoost : '0;

  // DETECTOR TARGET
  // With the training detector the loop settles where the detector mean equals the target,
  // not at its zero. On the 100 m cable the zero lies about 0.4 UI late, where the
  // equalizer does not train every pair. The data detector sits behind the trained FFE
  // and keeps its zero.
  logic signed [TedW:0] ted_target;
  logic signed [TedW:0] ted_error;

  assign ted_target = ted_train_i ? (TedW + 1)'(cfg_i.ted_target) <<< TargetShift : '0;
  assign ted_error = (TedW + 1)'(cross_now_q) - (TedW + 1)'(cross_prev_q) - ted_target;

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      ted_prop_q  <= ted_error + half_step(kp_shift);
      ted_integ_q <= ted_error + half_step(ctl_i.tim_ki);
      kp_q <= kp_shift;
      ki_q <= ctl_i.tim_ki;
    end
  end

  // LOOP GAINS
  logic signed [ScaledW-1:0] prop_full;
  logic signed [ScaledW-1:0] integ_full;
  logic signed [FREQ_W-1:0] prop_q;
  logic signed [FREQ_W-1:0] integ_q;
  logic step_valid_q;

  assign prop_full  = (ScaledW'(ted_prop_q) <<< GainBase) >>> kp_q;
  assign integ_full = (ScaledW'(ted_integ_q) <<< GainBase) >>> ki_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      prop_q       <= '0;
      integ_q      <= '0;
    end else begin
      step_valid_q <= ted_valid_q;
      if (ted_valid_q) begin
        prop_q  <= clip_step(prop_full);
        integ_q <= clip_step(integ_full);
      end
    end
  end

  function automatic logic signed [FREQ_W-1:0] clip_step(input logic signed [ScaledW-1:0] v);
    if (v > StepMax) return StepMax[FREQ_W-1:0];
    if (v < StepMin) return StepMin[FREQ_W-1:0];
    return v[FREQ_W-1:0];
  endfunction

  // RATE SCALING
  // A code is 1/1024 of a clk_i cycle, so a 2.5G symbol spans 2048 codes. Both
  // steps are doubled there to keep the loop gains per symbol of 5G.
  logic rate_2g5;
  logic signed [FREQ_W:0] prop_step;
  logic signed [FREQ_W:0] integ_step;

  assign rate_2g5   = (timebase_i.rate != RATE_5G);
  assign prop_step  = rate_2g5 ? ((FREQ_W + 1)'(prop_q) <<< 1) : (FREQ_W + 1)'(prop_q);
  assign integ_step = rate_2g5 ? ((FREQ_W + 1)'(integ_q) <<< 1) : (FREQ_W + 1)'(integ_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
    end else if (!estimating || estimate_load) begin
      estimate_q <= '0;
    end else if (step_valid_q) begin
      estimate_q <= estimate_q + EstimateW'(prop_step);
    end
  end

  // FREQUENCY INTEGRATOR
  logic signed [FREQ_W-1:0] freq_q;
  logic signed [FREQ_W+1:0] freq_sum;
  logic signed [EstimateW-1:0] freq_estimate;
  logic clip;

  assign clip = step_valid_q && freq_adapt && !freq_load_i
      && (freq_sum > FreqMax || freq_sum < FreqMin);

  assign freq_sum = (FREQ_W + 2)'(freq_q) + (FREQ_W + 2)'(integ_step);
  assign freq_estimate = EstimateW'(freq_q) + estimate_mean;

  function automatic logic signed [FREQ_W-1:0] freq_limit(logic signed [EstimateW-1:0] value);
    if (value > EstimateW'(FreqMax)) return FreqMax[FREQ_W-1:0];
    if (value < EstimateW'(FreqMin)) return FreqMin[FREQ_W-1:0];
    return value[FREQ_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else if (freq_load_i) begin
      freq_q <= freq_load_value_i;
    end else if (relisten) begin
      freq_q <= '0;
    end else if (runaway) begin
      freq_q <= search_next;
    end else if (guard_trip) begin
      freq_q <= guard_freq_q;
    end else if (estimate_load) begin
      freq_q <= freq_limit(freq_estimate);
    end else if (step_valid_q && freq_adapt) begin
      freq_q <= freq_limit(EstimateW'(freq_sum));
    end
  end

  assign freq_o = freq_q;

  // PHASE ACCUMULATOR
  // The increment is registered a cycle ahead to keep the accumulator loop
  // a single two-input add.
  logic signed [IncW-1:0] inc_q;
  logic [PhaseAccW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= (timebase_i.sym_en && loop_on ? IncW'(freq_q) : '0)
          + (step_valid_q && prop_on ? IncW'(prop_step) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (!loop_on) begin
      phase_q <= {cfg_i.phase_code, {PhaseFrac{1'b0}}};
    end else begin
      phase_q <= phase_q + PhaseAccW'(inc_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_code_o <= '0;
    end else begin
      phase_code_o <= loop_on ? phase_q[PhaseAccW-1-:PHASE_W] : cfg_i.phase_code;
    end
  end

  // TRACKING GUARD
  // Tracking resumes from a held frequency within a few ppm of the partner: in EQ the one held
  // since LISTEN, in DATA the stored or frozen one. At 5G pair A's decisions can still be wrong
  // early in EQ, and a loop that tracked on them ran its frequency to the limit and left no pair
  // converged. A frequency more than GuardFreq from the resumed value is therefore taken back
  // to it, and the phase-first period starts again.
  logic guarded_q;
  logic signed [FREQ_W:0] guard_drift;
  logic guard_mode_q;  // the mode of the last cycle held the frequency
  logic signed [FREQ_W-1:0] freq_mean_q;  // mean of the lock window that just ended
  logic window_done_q;  // its sums are ready
  logic window_steady;  // phase held, frequency off its limit and unclipped

  assign guard_drift = (FREQ_W + 1)'(freq_q) - (FREQ_W + 1)'(guard_freq_q);
  assign guard_trip = guarded_q && (ctl_i.tim_mode == TIM_TRACK) && !freq_load_i &&
      ((guard_drift > (GuardFreq <<< rate_2g5)) || (guard_drift < -(GuardFreq <<< rate_2g5)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_mode_q <= 1'b0;
      guarded_q    <= 1'b0;
      guard_freq_q <= '0;
    end else begin
      guard_mode_q <= (ctl_i.tim_mode inside {TIM_HOLD_FREQ, TIM_PHASE});
      if (ctl_i.tim_mode != TIM_TRACK) begin
        guarded_q <= 1'b0;
      end else if (guard_mode_q) begin
        guarded_q    <= 1'b1;
        guard_freq_q <= freq_q;
      end else if (freq_load_i) begin
        guard_freq_q <= freq_load_value_i;
      end else if (lock_o && window_done_q && window_steady) begin
        // A locked loop carries the guard value along, so that a partner drifting within its
        // range is followed rather than held off 10 ppm away.
        guard_freq_q <= freq_mean_q;
      end
    end
  end

  // LOCK DETECT
  // Lock needs the phase to hold against the partner as well as a still frequency. The
  // detector mean of a window stands for the phase error, so a window is quiet only while that
  // mean lies within PhaseBand of the target. A slipping phase sweeps the S-curve and fails
  // it, however still the frequency is. The frequency test takes the window mean of the
  // frequency, because the integrator alone wanders by a ppm or more at the detector noise
  // while the phase holds. The first window of a run is its reference, and seven more window
  // means must follow within lock_threshold of it. A ringing loop is nearly still at the peak
  // of an overshoot, so a window-to-window test would let lock rise there. Once locked, a
  // window keeps the lock while its phase holds.
  localparam logic [TedW+1:0] PhaseBand = (TedW + 2)'(1024);  // detector LSBs, about 0.06 UI
  localparam int unsigned TedSumW = TedW + 2 + WindowW;
  localparam int unsigned FreqSumW = FREQ_W + WindowW;

  logic [WindowW-1:0] window_q;
  logic [QuietW-1:0] quiet_q;
  logic signed [TedSumW-1:0] ted_sum_q;  // detector outputs of the window
  logic signed [FreqSumW-1:0] freq_sum_q;  // frequency of every symbol of the window
  logic signed [TedSumW-1:0] ted_sum;
  logic signed [FreqSumW-1:0] freq_sum_next;
  logic signed [TedSumW-1:0] ted_total_q;  // sums of the window that just ended
  logic limit_end_q;  // that window ended at a limit or clipped
  logic signed [FREQ_W-1:0] freq_ref_q;  // window mean of the run's first window
  logic signed [FREQ_W:0] drift;
  logic [FREQ_W:0] drift_abs;
  logic [TedSumW-1:0] ted_sum_abs;
  logic window_end;
  logic window_quiet;
  logic at_limit;
  logic clipped_q;  // the integrator clipped in this window
  logic measure;

  assign measure = freq_adapt;
  assign window_end = measure && timebase_i.sym_en && (window_q == WindowW'(LockWindow - 1));

  // Detector outputs lag their symbols by a few cycles, so each window sums the outputs that
  // arrive within it.
  assign ted_sum = ted_sum_q + ((prod_valid_q && measure) ? TedSumW'(ted_error) : '0);
  assign freq_sum_next = freq_sum_q + FreqSumW'(freq_q);
  assign at_limit = (freq_q == FreqMax[FREQ_W-1:0]) || (freq_q == FreqMin[FREQ_W-1:0]);

  // The window's sums are registered at its end and judged in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_done_q <= 1'b0;
      ted_total_q   <= '0;
      freq_mean_q   <= '0;
      limit_end_q   <= 1'b0;
    end else begin
      window_done_q <= window_end && loop_on && !runaway && !guard_trip && !relisten;
      if (window_end) begin
        ted_total_q <= ted_sum;
        freq_mean_q <= freq_sum_next[FreqSumW-1-:FREQ_W];
        limit_end_q <= at_limit || clipped_q;
      end
    end
  end

  assign ted_sum_abs = ted_total_q[TedSumW-1] ? -ted_total_q : ted_total_q;
  assign window_steady = !limit_end_q && (ted_sum_abs <= (TedSumW'(PhaseBand) << WindowW));

  // The threshold is doubled at 2.5G, where a ppm is twice the frequency LSBs.
  assign drift = (FREQ_W + 1)'(freq_mean_q) - (FREQ_W + 1)'(freq_ref_q);
  assign drift_abs = drift[FREQ_W] ? -drift : drift;
  assign window_quiet = window_steady && (quiet_q != '0)
      && (drift_abs <= ((FREQ_W + 1)'(cfg_i.lock_threshold) <<< rate_2g5));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q   <= '0;
      quiet_q    <= '0;
      ted_sum_q  <= '0;
      freq_sum_q <= '0;
      freq_ref_q <= '0;
    end else if (!loop_on || runaway || guard_trip || relisten) begin
      window_q   <= '0;
      ted_sum_q  <= '0;
      freq_sum_q <= '0;
      quiet_q    <= '0;
    end else begin
      if (!measure || window_end) begin
        window_q   <= '0;
        ted_sum_q  <= '0;
        freq_sum_q <= '0;
      end else begin
        ted_sum_q <= ted_sum;
        if (timebase_i.sym_en) begin
          window_q   <= window_q + 1'b1;
          freq_sum_q <= freq_sum_next;
        end
      end
      if (window_done_q) begin
        if (lock_o) begin
          quiet_q <= window_steady ? quiet_q : '0;
        end else if (window_quiet) begin
          quiet_q <= quiet_q + 1'b1;
        end else begin
          freq_ref_q <= freq_mean_q;
          quiet_q    <= window_steady ? QuietW'(1) : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clipped_q <= 1'b0;
    end else if (!loop_on || window_end || relisten) begin
      clipped_q <= 1'b0;
    end else if (clip) begin
      clipped_q <= 1'b1;
    end
  end

  assign lock_o = (quiet_q == QuietW'(LockWindows));

  // FREQUENCY SEARCH
  // At 5G pair A's decisions take tens of thousands of symbols to settle in
  // LISTEN, and until then the detector pulls towards a late sample. An
  // offset that moves the phase late (partner fast) then runs the frequency
  // to its limit, while one that moves it early is held. An acquisition
  // whose frequency ends LimitWindows lock windows in a row beyond 15/16 of
  // its range is restarted from the next candidate: a partner 100 ppm fast,
  // a partner 100 ppm slow, the nominal frequency, and so on. The restart
  // clears the lock run and begins a new phase-first period. A ringing loop
  // passes that level for a shorter time and is left alone. At 2.5G the
  // decisions settle within a few thousand symbols, inside the phase-first
  // period, and an offset of 200 ppm is close to the range, so the search
  // runs at 5G only.
  logic [SearchW-1:0] search_q;
  logic [LimitW-1:0] limit_windows_q;
  logic near_limit;

  assign near_limit = (freq_q >= RunawayFreq) || (freq_q <= -RunawayFreq);
  assign runaway = window_end && near_limit && (ctl_i.tim_mode == TIM_ACQUIRE) && !freq_load_i
      && !rate_2g5 && (limit_windows_q == LimitW'(LimitWindows - 1));

  always_comb begin
    unique case (search_q)
      SearchW'(0): search_next = -SearchStep;
      SearchW'(1): search_next = SearchStep;
      default:     search_next = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q        <= '0;
      limit_windows_q <= '0;
    end else if (ctl_i.tim_mode != TIM_ACQUIRE || runaway || relisten) begin
      search_q        <= (runaway && !relisten && search_q != SearchW'(2)) ? search_q + 1'b1 : '0;
      limit_windows_q <= '0;
    end else if (window_end) begin
      limit_windows_q <= near_limit ? limit_windows_q + 1'b1 : '0;
    end
  end

  // UNUSED
  logic unused;
  assign unused = ^{timebase_i, ctl_i, cfg_i};

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_outputs_known, {phase_code_o, freq_o, lock_o})
  `ABT_ASSERT_NEXT(a_off_holds_code, !loop_on, phase_code_o == $past(cfg_i.phase_code))
  `ABT_ASSERT_IMPLY(a_freq_in_range, 1'b1, freq_q != -(FREQ_W'(2 ** (FREQ_W - 1))))
  `ABT_ASSERT_NEXT(a_hold_keeps_freq,
                   ctl_i.tim_mode inside {TIM_HOLD_FREQ, TIM_PHASE} && !freq_load_i, $stable(freq_q))
  `ABT_ASSERT_IMPLY(a_off_no_lock, !loop_on && !$past(loop_on), !lock_o)
  `ABT_ASSERT_NEXT(a_lock_after_quiet_run, !lock_o && !window_done_q, !lock_o)
  `ABT_ASSERT_NEXT(a_lock_needs_phase, window_done_q && !window_steady, !lock_o)
  `ABT_ASSERT_NEXT(a_lock_falls_at_window_end,
                   lock_o && !window_done_q && loop_on && !runaway && !guard_trip && !relisten,
                   lock_o)
  `ABT_ASSERT_NEXT(a_guard_restores, guard_trip, freq_q == $past(guard_freq_q))
  `ABT_ASSERT_NEXT(a_relisten_restarts, relisten && !freq_load_i, !lock_o && (freq_q == '0))
  `ABT_ASSERT_IMPLY(a_estimate_in_acquire, estimate_load,
                    (ctl_i.tim_mode == TIM_ACQUIRE) && !settled)

endmodule

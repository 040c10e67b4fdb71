// Closed-loop testbench of the timing recovery with a sampled pulse model.
module tb_abt_timing;

  import abt_pkg::*;
  import abt_rand_pkg::*;

  // Cycles from a phase code to the detector input of the sample it sets: one
  // slot in the front end, then the converter input (2 slots), the canceller
  // sum (297 cycles at 5G, 355 at 2.5G), the AGC (2 slots) and the equalizer
  // from the main sample to the detector outputs (13 advances, 14 and 27
  // cycles). The loop itself adds 7 cycles.
  localparam int DelayCycles5G = 1 + 2 + 297 + 2 + 14;
  localparam int DelayCycles2G5 = 2 + 4 + 356 + 4 + 27;
  localparam int MaxDelayCycles = DelayCycles2G5;

  localparam int IsiSpan = 8;
  localparam real Level = 9.0;
  localparam real Rolloff = 0.5;
  localparam real PhaseStart = 0.37;  // UI, phase of the far end's ideal sampling instant
  localparam int TrackSymbols = 20000;
  localparam int HoldSymbols = 4000;
  localparam real MaxTrackRms = 0.02;  // UI
  localparam real MaxTrackMean = 0.01;
  localparam real MaxHoldDrift = 0.01;
  localparam real FreqToleranceppm = 2.0;
  localparam real LockToleranceppm = 2.0;  // frequency error allowed when lock rises
  localparam int EstimateSymbols = 8192 + 64;  // the estimate is loaded after 8192 symbols
  localparam real EstimateToleranceppm = 10.0;
  localparam real NoiseRms = 0.3;  // sample noise in symbol units
  localparam int GuardSymbols = 50000;  // tracking after the partner moved during a hold
  localparam real LockPhaseTolerance = 0.02;  // UI, mean error over the window before lock
  localparam int LockPhaseWindow = 1024;
  localparam real LockPhaseBand = 1024.0;  // detector LSB, window mean at which the phase holds
  localparam real MinSlip = 1.0;  // UI the slip test must see

  // Default gears of the timing loop, overridden by plusargs of the same names
  int   acquire_symbols = 80000;
  int   acquire_kp = 10;
  int   acquire_ki = 22;
  int   track_kp = 11;
  int   track_ki = 24;
  int   data_kp = 12;
  int   data_ki = 26;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  bit   rate_2g5 = 1'b0;
  int   delay_cycles = DelayCycles5G;

  always #1.25ns clk = !clk;

  // DESIGN
  timebase_t timebase;
  ctl_t ctl;
  cfg_t cfg;
  logic signed [SOFT_W+2:0] ted_sample;
  logic signed [PAM_W+1:0] ted_decision;
  logic ted_valid;
  logic [PHASE_W-1:0] phase_code;
  logic signed [FREQ_W-1:0] freq;
  logic lock;
  logic freq_load = 1'b0;
  logic ted_train = 1'b1;
  real phase_expect = 0.0;  // UI, where the detector mean meets its target
  logic signed [FREQ_W-1:0] freq_load_value = '0;

  abt_timing u_timing (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timebase_i       (timebase),
      .ctl_i            (ctl),
      .cfg_i            (cfg),
      .ted_sample_i     (ted_sample),
      .ted_decision_i   (ted_decision),
      .ted_valid_i      (ted_valid),
      .ted_train_i      (ted_train),
      .phase_code_o     (phase_code),
      .freq_o           (freq),
      .lock_o           (lock),
      .freq_load_i      (freq_load),
      .freq_load_value_i(freq_load_value)
  );

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
      timebase.sym_en <= 1'b1;
      timebase.blk_start <= 1'b1;
    end else begin
      logic [CYCLE_W-1:0] next_cycle;
      next_cycle = (timebase.cycle == CYCLE_W'(rate_2g5 ? 127 : 63)) ? '0 : timebase.cycle + 1'b1;
      timebase.cycle     <= next_cycle;
      timebase.blk_start <= next_cycle == '0;
      timebase.sym_en    <= !rate_2g5 || !next_cycle[0];
      timebase.rate      <= rate_2g5 ? RATE_2G5 : RATE_5G;
    end
  end

  // CHANNEL MODEL
  // A code is 1/1024 of a clk_i cycle, so the sample of symbol n is taken
  // code/(1024 * cycles_per_symbol) UI after the nominal instant, with the
  // code unwrapped as the front end does. The far end's ideal instant is at
  // PhaseStart + ppm * n. A larger code samples later. The sample sees the
  // code of delay_cycles cycles earlier and reaches the detector in the cycle
  // after its slot.
  real ppm;
  real codes_per_symbol = 1024.0;
  real freq_per_ppm = 1024.0 * 1048576.0 * 1.0e-6;
  real timing_error;
  real phase_drift;  // timing error without the wrap, so a slip shows
  longint unsigned symbol = 0;
  int code_line[MaxDelayCycles];
  real symbols[2*IsiSpan+1];
  bit silent = 1'b0;
  abt_rand symbol_draws = new("symbols");
  abt_rand noise_draws = new("noise");
  event symbol_done;

  function automatic real pulse(real t);
    real x = 3.14159265358979 * t;
    real denom = 1.0 - (2.0 * Rolloff * t) ** 2;
    if (t > -1e-9 && t < 1e-9) return 1.0;
    if (denom > -1e-6 && denom < 1e-6) return (3.14159265358979 / 4.0) * $sin(x) / x;
    return ($sin(x) / x) * $cos(Rolloff * x) / denom;
  endfunction

  function automatic real wrap_ui(real v);
    return v - $floor(v + 0.5);
  endfunction

  function automatic int unwrap_code(int previous, logic [PHASE_W-1:0] code);
    return previous + ((int'(code) - previous) % 1024 + 1536) % 1024 - 512;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MaxDelayCycles; i++) code_line[i] <= int'(cfg.phase_code);
      ted_valid <= 1'b0;
    end else begin
      ted_valid <= 1'b0;
      if (timebase.sym_en) begin
        real y;
        real delta;
        y = 0.0;
        for (int i = 2 * IsiSpan; i > 0; i--) symbols[i] = symbols[i-1];
        symbols[0] = (symbol_draws.range(1) == 1) ? Level : -Level;
        delta =
            wrap_ui(real'(code_line[delay_cycles-1]) / codes_per_symbol - PhaseStart
                    - ppm * real'(symbol));
        // symbols[IsiSpan] is the symbol being sampled, higher indices are older
        for (int k = -IsiSpan; k <= IsiSpan; k++) y += symbols[IsiSpan+k] * pulse(real'(k) + delta);
        y += NoiseRms * noise_draws.gaussian();
        timing_error <= delta;
        phase_drift <=
            real'(code_line[delay_cycles-1]) / codes_per_symbol - PhaseStart - ppm * real'(symbol);
        // A silent partner leaves noise, and the equalizer still slices it
        if (silent) y = 3.0 * NoiseRms * noise_draws.gaussian();
        ted_sample   <= (SOFT_W + 3)'($rtoi(y * 128.0));
        ted_decision <= (y >= 0.0) ? (PAM_W + 2)'(9) : -(PAM_W + 2)'(9);
        ted_valid    <= 1'b1;
        symbol       <= symbol + 1;
        ->symbol_done;
      end
      for (int i = MaxDelayCycles - 1; i > 0; i--) code_line[i] <= code_line[i-1];
      code_line[0] <= unwrap_code(code_line[0], phase_code);
    end
  end

  // HELPERS
  task automatic run_symbols(int count, output real mean, output real rms);
    real sum = 0.0;
    real sum_sq = 0.0;
    for (int i = 0; i < count; i++) begin
      @(symbol_done);
      @(negedge clk);
      sum += timing_error;
      sum_sq += timing_error * timing_error;
    end
    mean = sum / count;
    rms  = $sqrt(sum_sq / count);
  endtask

  // Mean detector output at a phase error, in detector LSBs, with every decision right
  function automatic real detector_mean(real delta);
    return 128.0 * 9.0 * Level * (pulse(1.0 + delta) - pulse(-1.0 + delta));
  endfunction

  // Phase error at which the detector mean equals the target, by bisection. The mean falls
  // as the sample moves late.
  function automatic real target_phase(real target);
    real early = -0.45;
    real late = 0.45;
    for (int i = 0; i < 40; i++) begin
      real middle = 0.5 * (early + late);
      if (detector_mean(middle) > target) early = middle;
      else late = middle;
    end
    return 0.5 * (early + late);
  endfunction

  // Frequency term further than tolerance_ppm from the expected value
  function automatic bit freq_off(real value, real wanted, real tolerance_ppm);
    return value - wanted > tolerance_ppm * freq_per_ppm ||
        value - wanted < -tolerance_ppm * freq_per_ppm;
  endfunction

  task automatic track(int kp, int ki, string name, real freq_expect);
    real mean;
    real rms;
    real freq_error;
    ctl.tim_mode = TIM_TRACK;
    ctl.tim_kp   = 5'(kp);
    ctl.tim_ki   = 5'(ki);
    run_symbols(TrackSymbols, mean, rms);
    freq_error = $itor(freq) - freq_expect;
    $display("%s: freq %0d (%.3f ppm off), error mean %.4f rms %.4f UI", name, freq,
             freq_error / freq_per_ppm, mean, rms);
    mean -= phase_expect;
    rms = $sqrt(rms * rms - 2.0 * phase_expect * (mean + phase_expect) +
                phase_expect * phase_expect);
    if (rms > MaxTrackRms || mean > MaxTrackMean || mean < -MaxTrackMean) begin
      $error("%s: tracking error too large", name);
      errors++;
    end
    if (freq_off($itor(freq), freq_expect, FreqToleranceppm)) begin
      $error("%s: frequency term %0d is not the offset %0.0f", name, freq, freq_expect);
      errors++;
    end
  endtask

  // Frequency lock is timed from the start of acquisition
  longint unsigned acquire_start = 0;
  longint unsigned lock_symbol = 0;
  bit lock_seen = 1'b0;
  logic signed [FREQ_W-1:0] lock_freq;

  bit acquiring = 1'b0;

  // Timing error over the last LockPhaseWindow symbols, kept so that the phase at the rise of
  // lock can be checked against the one the bench solves from its pulse
  real recent_errors[LockPhaseWindow];
  real recent_sum = 0.0;
  real lock_phase;

  always @(posedge clk) begin
    if (timebase.sym_en && rst_n) begin
      recent_sum = recent_sum - recent_errors[symbol%LockPhaseWindow] + timing_error;
      recent_errors[symbol%LockPhaseWindow] = timing_error;
    end
    if (lock && !lock_seen && acquiring) begin
      lock_seen   <= 1'b1;
      lock_symbol <= symbol - acquire_start;
      lock_freq   <= freq;
      lock_phase  <= recent_sum / real'(LockPhaseWindow);
    end
  end

  // The frequency estimate of the acquisition, just after the integrator joins
  bit estimate_seen = 1'b0;
  logic signed [FREQ_W-1:0] estimate_freq;

  always @(posedge clk) begin
    if (ctl.tim_mode == TIM_ACQUIRE && !estimate_seen && symbol - acquire_start == EstimateSymbols)
    begin
      estimate_seen <= 1'b1;
      estimate_freq <= freq;
    end
  end

  // Restarts of the frequency search, each a jump onto a candidate: a partner
  // 100 ppm fast, 100 ppm slow, then the nominal frequency. The frequency of
  // every symbol is kept for the last SearchHistory symbols, so that the
  // window ends ahead of a restart can be checked.
  localparam int SearchHistory = 8192;
  localparam int SearchWindow = 1024;  // symbols per lock window
  localparam int SearchWindows = 4;  // window ends beyond the level before a restart
  localparam int SearchSettle = 8192;  // phase-first period ahead of the first window
  // 15/16 of the range, less 1 ppm for the cycle at which the bench samples
  localparam int RunawayLevel = 15 * 2 ** (FREQ_W - 5) - 1074;

  int search_loads[$];
  longint search_symbols[$];
  int search_faults = 0;
  logic signed [FREQ_W-1:0] freq_last = '0;
  logic signed [FREQ_W-1:0] freq_history[SearchHistory];

  function automatic bit search_candidate(logic signed [FREQ_W-1:0] value);
    return value == -107374 || value == 107374 || value == 0;
  endfunction

  function automatic bit beyond_level(logic signed [FREQ_W-1:0] value);
    return int'(value) >= RunawayLevel || int'(value) <= -RunawayLevel;
  endfunction

  always @(posedge clk) begin
    freq_last <= freq;
    if (timebase.sym_en) freq_history[symbol%SearchHistory] <= freq;
    if (acquiring && search_candidate(freq) && (freq - freq_last > 50000 || freq_last - freq > 50000))
    begin
      longint at;
      longint since;
      at = symbol - acquire_start;
      since = search_symbols.size() == 0 ? at : at - search_symbols[search_symbols.size()-1];
      $display("search restart onto %0d after %0d symbols", freq, at);
      search_loads.push_back(int'(freq));
      search_symbols.push_back(at);

      // a new phase-first period and four windows must pass between restarts
      if (since < SearchSettle + SearchWindows * SearchWindow) begin
        $error("restart %0d symbols after the last one, at least %0d expected", since,
               SearchSettle + SearchWindows * SearchWindow);
        search_faults++;
      end

      // the frequency before the restart and at the three window ends ahead
      for (int w = 0; w < SearchWindows; w++) begin
        logic signed [FREQ_W-1:0] ended;
        ended = freq_history[(symbol-1-longint'(w*SearchWindow))%SearchHistory];
        if (!beyond_level(ended)) begin
          $error("restart with the frequency at %0d %0d windows before it, inside 15/16 of the range",
                 ended, w);
          search_faults++;
        end
      end
    end
  end

  // TEST END
  task automatic check_no_lock(string what);
    if (lock_seen || lock) begin
      $error("lock rose %s", what);
      errors++;
    end
  endtask

  task automatic finish_test();
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  endtask

  // WATCHDOG
  initial begin
    void'($value$plusargs("acquire_symbols=%d", acquire_symbols));
    #((acquire_symbols + 2 * TrackSymbols + 4 * HoldSymbols + 1000) * 2 * 2.5ns);
    $display("watchdog expired");
    $display("TEST FAILED");
    $fatal(1);
  end

  // MAIN SEQUENCE
  initial begin
    real mean;
    real rms;
    real freq_expect;
    logic signed [FREQ_W-1:0] held;
    real hold_start;
    real slip_start;
    int threshold;
    int target;

    if (!$value$plusargs("ppm=%f", ppm)) ppm = 200.0;
    rate_2g5 = $test$plusargs("rate2g5");
    delay_cycles = rate_2g5 ? DelayCycles2G5 : DelayCycles5G;
    void'($value$plusargs("acquire_symbols=%d", acquire_symbols));
    void'($value$plusargs("acquire_kp=%d", acquire_kp));
    void'($value$plusargs("acquire_ki=%d", acquire_ki));
    void'($value$plusargs("track_kp=%d", track_kp));
    void'($value$plusargs("track_ki=%d", track_ki));
    void'($value$plusargs("data_kp=%d", data_kp));
    void'($value$plusargs("data_ki=%d", data_ki));
    $display(
        "rate %s, %0.0f ppm, %0d cycles from the phase code to the detector, gains %0d/%0d, %0d/%0d, %0d/%0d",
        rate_2g5 ? "2.5G" : "5G", ppm, delay_cycles, acquire_kp, acquire_ki, track_kp, track_ki,
        data_kp, data_ki);
    ppm = ppm * 1e-6;
    codes_per_symbol = rate_2g5 ? 2048.0 : 1024.0;
    freq_per_ppm = codes_per_symbol * 1048576.0 * 1.0e-6;
    freq_expect = ppm * codes_per_symbol * 1048576.0;

    ctl = '0;
    cfg = '0;
    ctl.tim_mode = TIM_OFF;
    ctl.tim_kp = 5'(acquire_kp);
    ctl.tim_ki = 5'(acquire_ki);
    cfg.phase_code = 10'd300;
    cfg.lock_threshold = 16'd1024;  // about 1 ppm per window
    if ($value$plusargs("lock_threshold=%d", threshold)) cfg.lock_threshold = 16'(threshold);
    if ($value$plusargs("ted_target=%d", target)) cfg.ted_target = TED_TARGET_W'(target);
    // The data detector must ignore the target.
    ted_train = !$test$plusargs("data_detector");
    if (ted_train) phase_expect = target_phase(256.0 * real'(cfg.ted_target));
    $display("detector target %0d, lock expected %.4f UI from the zero", int'(cfg.ted_target),
             phase_expect);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // Master mode holds the programmed code
    if (phase_code !== 10'd300 || lock !== 1'b0) begin
      $error("TIM_OFF: code %0d lock %b", phase_code, lock);
      errors++;
    end

    // Acquisition. The search of TIM_ACQUIRE would restart a loop at its
    // frequency limit, so the limit case runs with the same lock detect in
    // TIM_TRACK.
    acquire_start = symbol;
    acquiring = 1'b1;
    ctl.tim_mode = ($test$plusargs("unstable") || $test$plusargs("slip") || $test$plusargs("band"))
        ? TIM_TRACK : TIM_ACQUIRE;
    slip_start = phase_drift;
    if ($test$plusargs("search")) begin
      // The loop specification sets no time for the frequency to run away
      // from a candidate, so the search runs until the third restart, within
      // acquire_symbols.
      int acquired;
      acquired = 0;
      while (acquired < acquire_symbols && search_loads.size() < 3) begin
        run_symbols(SearchWindow, mean, rms);
        acquired += SearchWindow;
      end
    end else begin
      run_symbols(acquire_symbols, mean, rms);
    end
    acquiring = 1'b0;
    $display(
        "acquire: freq %0d (expected %0.0f), lock %b after %0d symbols, error mean %.4f rms %.4f UI",
        freq, freq_expect, lock, lock_symbol, mean, rms);

    // An offset beyond the loop's range runs the frequency away from each
    // candidate of the search in turn, and lock never rises. The search runs
    // at 5G only.
    if ($test$plusargs("search")) begin
      int step;
      step = 107374;
      $display("search: %0d candidate loads %p", search_loads.size(), search_loads);
      if (search_loads.size() < 3) begin
        $error("%0d search restarts, at least 3 expected", search_loads.size());
        errors++;
      end else if (search_loads[0] != -step || search_loads[1] != step || search_loads[2] != 0) begin
        $error("search candidates %0d %0d %0d, expected %0d %0d 0", search_loads[0],
               search_loads[1], search_loads[2], -step, step);
        errors++;
      end
      check_no_lock("during the search");
      errors += search_faults;
      finish_test();
    end

    // Tracking that resumes from a hold keeps within 10 ppm of the frequency it resumed from.
    // The partner moves by 50 ppm during the hold, so the loop leaves that band and is taken
    // back to the resumed frequency, again and again, instead of following it.
    if ($test$plusargs("guard")) begin
      logic signed [FREQ_W-1:0] resumed;
      real guard_lsb;
      real widest;
      int returns;
      bit away;
      ctl.tim_mode = TIM_HOLD_FREQ;
      run_symbols(1000, mean, rms);
      resumed = freq;
      ppm = ppm + 50.0e-6;
      ctl.tim_mode = TIM_TRACK;
      ctl.tim_kp = 5'(track_kp);
      ctl.tim_ki = 5'(track_ki);
      guard_lsb = 10.0 * 1073.74 * (rate_2g5 ? 2.0 : 1.0);
      widest = 0.0;
      returns = 0;
      away = 1'b0;
      repeat (GuardSymbols * (rate_2g5 ? 2 : 1)) begin
        @(negedge clk);
        if (real'(freq) - real'(resumed) > widest) widest = real'(freq) - real'(resumed);
        if (real'(resumed) - real'(freq) > widest) widest = real'(resumed) - real'(freq);
        if (freq != resumed) away = 1'b1;
        else if (away) begin
          returns++;
          away = 1'b0;
        end
      end
      $display("guard: resumed at %0d, widest departure %0.0f LSB, %0d returns", resumed, widest,
               returns);
      if (widest > guard_lsb + 64.0) begin
        $error("tracking left the resumed frequency by %0.0f LSB, the guard is %0.0f", widest,
               guard_lsb);
        errors++;
      end
      if (returns == 0) begin
        $error("tracking was never taken back to the resumed frequency");
        errors++;
      end
      $display("%0d errors", errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      if (errors != 0) $fatal(1);
      $finish;
    end

    // A proportional path too weak for the offset, with an integrator too slow to move, leaves
    // the frequency still while the phase slips through the detector's S-curve. Lock must not
    // rise on the still frequency.
    if ($test$plusargs("slip")) begin
      real slipped;
      slipped = phase_drift - slip_start;
      $display("slip: phase moved %.2f UI against the partner, frequency %0d", slipped, freq);
      if (slipped < MinSlip && slipped > -MinSlip) begin
        $error("the phase moved %.2f UI, the test needs a slip of at least %.1f UI", slipped,
               MinSlip);
        errors++;
      end
      check_no_lock("with the phase slipping");
      finish_test();
    end

    // The proportional path alone holds a small offset, with the integrator steps rounded to
    // zero, so the frequency is still and the detector mean stays off zero by the offset over
    // the proportional gain. Lock must rise while that mean lies inside the phase band.
    if ($test$plusargs("band")) begin
      real held_mean;
      real model_mean;
      model_mean = freq_expect / ((rate_2g5 ? 2.0 : 1.0) * 2.0 ** (16 - acquire_kp));
      held_mean = detector_mean(recent_sum / real'(LockPhaseWindow));
      $display("band: detector mean %.0f LSB at the held phase, %.0f from the loop equations",
               held_mean, model_mean);
      $display("band: lock %b after %0d symbols", lock, lock_symbol);
      if (model_mean < LockPhaseBand / 2.0 || model_mean > LockPhaseBand * 7.0 / 8.0) begin
        $error("the offset gives a detector mean of %.0f LSB, outside the upper half of the band",
               model_mean);
        errors++;
      end
      if (held_mean - model_mean > model_mean / 4.0 || model_mean - held_mean > model_mean / 4.0)
      begin
        $error("the loop held the phase at a detector mean of %.0f LSB, %.0f expected", held_mean,
               model_mean);
        errors++;
      end
      if (!lock_seen) begin
        $error("no lock with the phase held inside the band");
        errors++;
      end
      finish_test();
    end

    // An offset beyond the loop's range holds the frequency at its limit,
    // where it is still but must not be taken for lock
    if ($test$plusargs("unstable")) begin
      if (freq < FREQ_W'(2 ** (FREQ_W - 1) - 4096) && freq > -FREQ_W'(2 ** (FREQ_W - 1) - 4096)) begin
        $error("frequency term %0d is not near its limit", freq);
        errors++;
      end
      check_no_lock("with the frequency at its limit");
      finish_test();
    end

    if (lock !== 1'b1) begin
      $error("no frequency lock after acquisition");
      errors++;
    end

    // The estimate at the end of the phase-first period. A proportional shift
    // above 10 leaves a 200 ppm offset 0.4 UI or more from the zero while the
    // frequency is held, so the phase slips and the ring tests skip the check.
    if (acquire_kp > 10) begin
      $display("estimate: not checked with acquire_kp %0d", acquire_kp);
    end else if (!estimate_seen) begin
      $error("acquisition ended before the frequency estimate");
      errors++;
    end else begin
      $display("estimate: freq %0d, %.3f ppm off", estimate_freq,
               (real'(estimate_freq) - freq_expect) / freq_per_ppm);
      if (freq_off(real'(estimate_freq), freq_expect, EstimateToleranceppm)) begin
        $error("frequency estimate %0d, offset %0.0f", estimate_freq, freq_expect);
        errors++;
      end
    end

    // Lock must not rise on a pass of the frequency through the offset
    if (lock_seen) begin
      $display("lock: freq %0d at the rise, %.3f ppm off", lock_freq,
               (real'(lock_freq) - freq_expect) / freq_per_ppm);
      if (freq_off(real'(lock_freq), freq_expect, LockToleranceppm)) begin
        $error("lock rose with the frequency term %0d, offset %0.0f", lock_freq, freq_expect);
        errors++;
      end
      $display("lock: error mean %.4f UI over the %0d symbols before the rise, %.4f UI expected",
               lock_phase, LockPhaseWindow, phase_expect);
      if (lock_phase - phase_expect > LockPhaseTolerance ||
          lock_phase - phase_expect < -LockPhaseTolerance) begin
        $error("lock rose %.4f UI from the phase of the target", lock_phase - phase_expect);
        errors++;
      end
    end

    // Tracking with the training and data gains
    track(track_kp, track_ki, "track", freq_expect);
    track(data_kp, data_ki, "data", freq_expect);

    // Partner silent with the frequency held
    ctl.tim_mode = TIM_HOLD_FREQ;
    silent = 1'b1;
    held = freq;
    hold_start = timing_error;
    run_symbols(HoldSymbols, mean, rms);
    $display("hold: freq %0d, error from %.4f to %.4f UI", freq, hold_start, timing_error);
    if (freq !== held) begin
      $error("frequency moved in TIM_HOLD_FREQ");
      errors++;
    end
    if (timing_error - hold_start > MaxHoldDrift || timing_error - hold_start < -MaxHoldDrift) begin
      $error("phase moved by %.4f UI with the frequency held", timing_error - hold_start);
      errors++;
    end
    silent = 1'b0;

    // Pair A frozen
    ctl.tim_mode = TIM_TRACK;
    ctl.freeze[0] = 1'b1;
    held = freq;
    run_symbols(HoldSymbols, mean, rms);
    if (freq !== held) begin
      $error("frequency moved with pair A frozen");
      errors++;
    end
    ctl.freeze[0] = 1'b0;

    // Snapshot load
    freq_load_value = -held;
    freq_load = 1'b1;
    @(negedge clk);
    freq_load = 1'b0;
    if (freq !== -held) begin
      $error("frequency load gave %0d, expected %0d", freq, -held);
      errors++;
    end

    // Back to the master code
    ctl.tim_mode = TIM_OFF;
    repeat (3) @(negedge clk);
    if (phase_code !== 10'd300 || lock !== 1'b0) begin
      $error("TIM_OFF after tracking: code %0d lock %b", phase_code, lock);
      errors++;
    end

    finish_test();
  end

endmodule

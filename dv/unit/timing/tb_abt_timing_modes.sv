// Closed-loop testbench of the timing recovery across mode changes, freezes and target writes.
module tb_abt_timing_modes;

  import abt_pkg::*;
  import abt_rand_pkg::*;

  // Cycles from a phase code to the detector input of the sample it sets, as in the
  // timing bench (timing note, Gains)
  localparam int DelayCycles5G = 1 + 2 + 297 + 2 + 14;
  localparam int DelayCycles2G5 = 2 + 4 + 356 + 4 + 27;
  localparam int MaxDelayCycles = DelayCycles2G5;

  localparam int IsiSpan = 8;
  localparam real Level = 9.0;
  localparam real Rolloff = 0.5;
  localparam real PhaseStart = 0.37;  // UI
  localparam real NoiseRms = 0.3;

  // Figures of the timing note
  localparam int PhaseFirstSymbols = 8192;
  localparam real GuardPpm = 10.0;
  localparam real EstimateTolerancePpm = 10.0;
  localparam real FreqTolerancePpm = 2.0;
  localparam real MaxTrackMean = 0.01;  // UI

  // Gears of the register defaults
  localparam int AcquireKp = 10;
  localparam int AcquireKi = 22;
  localparam int TrackKp = 11;
  localparam int TrackKi = 24;
  localparam int DataKp = 12;
  localparam int DataKi = 26;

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

  abt_timing u_timing (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timebase_i       (timebase),
      .ctl_i            (ctl),
      .cfg_i            (cfg),
      .ted_sample_i     (ted_sample),
      .ted_decision_i   (ted_decision),
      .ted_valid_i      (ted_valid),
      .ted_train_i      (1'b1),
      .phase_code_o     (phase_code),
      .freq_o           (freq),
      .lock_o           (lock),
      .freq_load_i      (1'b0),
      .freq_load_value_i('0)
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
  // Raised-cosine pulse with PAM2 symbols, sampled at the unwrapped code of
  // delay_cycles earlier. The far end's ideal instant is PhaseStart + ppm * n.
  real ppm;
  real codes_per_symbol = 1024.0;
  real freq_per_ppm = 1024.0 * 1048576.0 * 1.0e-6;
  real timing_error;
  real far_phase = 0.0;  // UI, the far end's drift so far
  longint unsigned symbol = 0;
  int code_line[MaxDelayCycles];
  real symbols[2*IsiSpan+1];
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

  // The partner's drift is summed per symbol, so that its offset may change during a run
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
        far_phase = far_phase + ppm;
        delta =
            wrap_ui(real'(code_line[delay_cycles-1]) / codes_per_symbol - PhaseStart - far_phase);
        for (int k = -IsiSpan; k <= IsiSpan; k++) y += symbols[IsiSpan+k] * pulse(real'(k) + delta);
        y += NoiseRms * noise_draws.gaussian();
        timing_error <= delta;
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
  // Mean detector output at a phase error with every decision right, in detector LSBs
  function automatic real detector_mean(real delta);
    return 128.0 * 9.0 * Level * (pulse(1.0 + delta) - pulse(-1.0 + delta));
  endfunction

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

  function automatic real ppm_of(real value);
    return value / freq_per_ppm;
  endfunction

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  task automatic run_symbols(int count, output real mean);
    real sum = 0.0;
    for (int i = 0; i < count; i++) begin
      @(symbol_done);
      @(negedge clk);
      sum += timing_error;
    end
    mean = sum / count;
  endtask

  task automatic set_mode(tim_mode_e mode, int kp, int ki);
    @(negedge clk);
    ctl.tim_mode = mode;
    ctl.tim_kp   = 5'(kp);
    ctl.tim_ki   = 5'(ki);
  endtask

  // Acquisition with the default gears until lock, within the given symbols
  task automatic acquire(int limit);
    int  count = 0;
    real mean;
    set_mode(TIM_ACQUIRE, AcquireKp, AcquireKi);
    while (!lock && count < limit) begin
      run_symbols(1024, mean);
      count += 1024;
    end
    $display("acquire: lock %b after %0d symbols, freq %0d (%.2f ppm off)", lock, count, freq,
             ppm_of(real'(freq)) - ppm * 1.0e6);
    if (!lock) fail("no lock in acquisition");
  endtask

  // SCENARIOS

  // A slave enters EQ from TIMING, so its TIM_TRACK follows TIM_PHASE. The mode
  // table puts that entry under the tracking guard, and a phase-first period that
  // ran in TIM_PHASE is not repeated. The partner moves by 50 ppm while the
  // frequency is held, so a guarded loop is set back to the resumed value.
  task automatic phase_then_track();
    logic signed [FREQ_W-1:0] held;
    logic signed [FREQ_W-1:0] resumed;
    real guard_lsb = GuardPpm * freq_per_ppm;
    real widest = 0.0;
    real mean;
    int returns = 0;
    int first_move = -1;
    bit away = 1'b0;

    acquire(120000);
    set_mode(TIM_HOLD_FREQ, TrackKp, TrackKi);
    held = freq;
    run_symbols(1000, mean);
    ppm = ppm + 50.0e-6;

    set_mode(TIM_PHASE, TrackKp, TrackKi);
    for (int i = 0; i < 2 * PhaseFirstSymbols; i++) begin
      run_symbols(1, mean);
      if (freq !== held) begin
        fail($sformatf("frequency moved from %0d to %0d in TIM_PHASE", held, freq));
        break;
      end
    end

    set_mode(TIM_TRACK, TrackKp, TrackKi);
    resumed = freq;
    for (int i = 0; i < 50000 * (rate_2g5 ? 2 : 1); i++) begin
      @(negedge clk);
      if (freq != resumed && first_move < 0) first_move = i;
      if (real'(freq) - real'(resumed) > widest) widest = real'(freq) - real'(resumed);
      if (real'(resumed) - real'(freq) > widest) widest = real'(resumed) - real'(freq);
      if (freq != resumed) away = 1'b1;
      else if (away) begin
        returns++;
        away = 1'b0;
      end
    end
    $display(
        "track after phase: resumed at %0d, first move after %0d cycles, widest %0.0f LSB, %0d returns",
        resumed, first_move, widest, returns);
    if (first_move < 0 || first_move > 2048 * (rate_2g5 ? 2 : 1))
      fail("the integrator did not join at once, so the phase-first period was repeated");
    if (widest > guard_lsb + 64.0)
      fail($sformatf(
           "tracking left the resumed frequency by %0.0f LSB, the guard is %0.0f", widest, guard_lsb
           ));
    if (returns == 0)
      fail("tracking after TIM_PHASE was never taken back to the resumed frequency");
  endtask

  // Pair A is frozen in the second half of the phase-first period of an
  // acquisition. The period starts again when the detector comes back on, and
  // the estimate is the mean over the second half of that new period.
  task automatic freeze_in_estimate();
    real freq_expect = ppm * codes_per_symbol * 1048576.0;
    real mean;
    int  since_release = 0;
    set_mode(TIM_ACQUIRE, AcquireKp, AcquireKi);
    run_symbols(6000, mean);
    ctl.freeze[0] = 1'b1;
    run_symbols(1000, mean);
    ctl.freeze[0] = 1'b0;

    // frequency held until the new period ends
    for (int i = 0; i < PhaseFirstSymbols - 8; i++) begin
      run_symbols(1, mean);
      if (freq !== '0) begin
        fail($sformatf("the integrator joined %0d symbols after the freeze ended", i));
        break;
      end
    end
    run_symbols(72, mean);
    $display("estimate after the freeze: freq %0d, %.2f ppm off", freq, ppm_of(
             real'(freq) - freq_expect));
    if (ppm_of(
            real'(freq) - freq_expect
        ) > EstimateTolerancePpm || ppm_of(
            real'(freq) - freq_expect
        ) < -EstimateTolerancePpm)
      fail("frequency estimate after a freeze in the phase-first period is off");
    acquire(120000);
  endtask

  // TED_TARGET written while the loop tracks. The loop must settle where the
  // detector mean meets the new target.
  task automatic target_write();
    real freq_expect = ppm * codes_per_symbol * 1048576.0;
    real mean;
    real phase_target;
    int  target = 2;
    void'($value$plusargs("new_target=%d", target));
    acquire(120000);
    set_mode(TIM_TRACK, TrackKp, TrackKi);
    run_symbols(10000, mean);
    cfg.ted_target = TED_TARGET_W'(target);
    phase_target   = target_phase(256.0 * real'(target));
    run_symbols(30000, mean);
    run_symbols(20000, mean);
    $display(
        "target %0d written while tracking: phase mean %.4f UI, expected %.4f, freq %.2f ppm off",
        target, mean, phase_target, ppm_of(real'(freq) - freq_expect));
    if (mean - phase_target > MaxTrackMean || mean - phase_target < -MaxTrackMean)
      fail("the loop did not settle at the new target");
    if (ppm_of(
            real'(freq) - freq_expect
        ) > FreqTolerancePpm || ppm_of(
            real'(freq) - freq_expect
        ) < -FreqTolerancePpm)
      fail("frequency term off after the target write");
  endtask

  // A partner that drifts in DATA. After a capture the loop resumes tracking
  // from the frozen frequency under the guard, and the partner then moves by
  // 15 ppm, inside the range of the requirement, and stays there. A second-order
  // loop that tracks the range ends on the new frequency with the phase at its
  // target and holds lock.
  task automatic drift_in_data();
    real mean;
    real start_ppm = ppm;
    real drift_ppm = 15.0;
    real end_ppm;
    int  ramp = 100000;
    void'($value$plusargs("drift_ppm=%f", drift_ppm));
    end_ppm = ppm - drift_ppm * 1.0e-6;
    acquire(120000);
    set_mode(TIM_HOLD_FREQ, DataKp, DataKi);
    run_symbols(1000, mean);
    set_mode(TIM_TRACK, DataKp, DataKi);
    run_symbols(20000, mean);
    for (int i = 0; i < ramp; i += 100) begin
      ppm = start_ppm + (end_ppm - start_ppm) * real'(i) / real'(ramp);
      run_symbols(100, mean);
    end
    ppm = end_ppm;
    run_symbols(60000, mean);
    run_symbols(20000, mean);
    $display("drift from %.1f to %.1f ppm: freq %0d (%.2f ppm off), phase mean %.4f UI, lock %b",
             start_ppm * 1.0e6, end_ppm * 1.0e6, freq, ppm_of(real'(freq)) - end_ppm * 1.0e6, mean,
             lock);
    if (ppm_of(
            real'(freq)
        ) - end_ppm * 1.0e6 > FreqTolerancePpm || ppm_of(
            real'(freq)
        ) - end_ppm * 1.0e6 < -FreqTolerancePpm)
      fail("the frequency term did not follow the partner's drift");
    if (mean > MaxTrackMean || mean < -MaxTrackMean) fail("phase off its target after the drift");
    if (!lock) fail("no lock after the drift");
  endtask

  // A fallback from a locked link. The loop tracks, holds its frequency in RESTORE and then
  // enters LISTEN, where it must acquire as after reset: lock low and the frequency at zero in
  // the cycle after the entry, the frequency held through a new phase-first period, an estimate
  // near the offset, and lock again.
  task automatic fallback_to_listen();
    real freq_expect = ppm * codes_per_symbol * 1048576.0;
    real mean;
    acquire(120000);
    set_mode(TIM_TRACK, DataKp, DataKi);
    run_symbols(5000, mean);
    set_mode(TIM_HOLD_FREQ, DataKp, DataKi);
    run_symbols(500, mean);
    if (!lock) fail("lock lost before the fallback");

    set_mode(TIM_ACQUIRE, AcquireKp, AcquireKi);
    ctl.state = ST_LISTEN;
    ctl.pipe_restart = 1'b1;
    @(negedge clk);
    ctl.pipe_restart = 1'b0;
    @(negedge clk);
    if (lock) fail("lock of the old link carried into LISTEN");
    if (freq !== '0) fail($sformatf("frequency %0d carried into LISTEN", freq));

    for (int i = 0; i < PhaseFirstSymbols - 8; i++) begin
      run_symbols(1, mean);
      if (freq !== '0 || lock) begin
        fail($sformatf("frequency %0d or lock %b %0d symbols into LISTEN", freq, lock, i));
        break;
      end
    end
    run_symbols(72, mean);
    $display("estimate after the fallback: freq %0d, %.2f ppm off", freq, ppm_of(
             real'(freq) - freq_expect));
    if (ppm_of(real'(freq) - freq_expect) > EstimateTolerancePpm ||
        ppm_of(real'(freq) - freq_expect) < -EstimateTolerancePpm)
      fail("frequency estimate after the fallback is off");
    acquire(120000);
  endtask

  // WATCHDOG
  initial begin
    #(600000 * 2 * 2.5ns);
    $display("watchdog expired");
    $display("TEST FAILED");
    $fatal(1);
  end

  // MAIN SEQUENCE
  initial begin
    string scenario;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 100.0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "phase_track";
    rate_2g5 = $test$plusargs("rate2g5");
    delay_cycles = rate_2g5 ? DelayCycles2G5 : DelayCycles5G;
    $display("%s at %s, %0.0f ppm", scenario, rate_2g5 ? "2.5G" : "5G", ppm);
    ppm = ppm * 1e-6;
    codes_per_symbol = rate_2g5 ? 2048.0 : 1024.0;
    freq_per_ppm = codes_per_symbol * 1048576.0 * 1.0e-6;

    ctl = '0;
    cfg = '0;
    ctl.tim_mode = TIM_OFF;
    cfg.phase_code = 10'd300;
    cfg.lock_threshold = 16'd1024;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    case (scenario)
      "phase_track": phase_then_track();
      "freeze_estimate": freeze_in_estimate();
      "target_write": target_write();
      "drift": drift_in_data();
      "fallback": fallback_to_listen();
      default: fail({"unknown scenario ", scenario});
    endcase

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

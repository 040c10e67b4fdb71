// Closed-loop testbench of the timing recovery with a sampled pulse model.
module tb_abt_timing;

  import abt_pkg::*;

  localparam int LoopDelay = 220;  // symbols from a phase code to the samples it sets
  localparam int IsiSpan = 8;
  localparam real Level = 9.0;
  localparam real Rolloff = 0.5;
  localparam real PhaseStart = 0.37;  // UI, phase of the far end's ideal sampling instant
  localparam int AcquireSymbols = 80000;
  localparam int TrackSymbols = 20000;
  localparam int HoldSymbols = 4000;
  localparam real MaxTrackRms = 0.02;  // UI
  localparam real MaxTrackMean = 0.01;
  localparam real MaxHoldDrift = 0.01;
  localparam real FreqTolerance = 2147.0;  // 2 ppm in frequency LSBs
  localparam real NoiseRms = 0.3;  // sample noise in symbol units

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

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
      .phase_code_o     (phase_code),
      .freq_o           (freq),
      .lock_o           (lock),
      .freq_load_i      (freq_load),
      .freq_load_value_i(freq_load_value)
  );

  // CHANNEL MODEL
  // The sample of symbol n is taken at code/1024 UI after the nominal
  // instant, and the far end's ideal instant is at PhaseStart + ppm * n.
  // A larger code samples later. The samples see the code of LoopDelay
  // symbols earlier, like the equalizer and canceller pipeline.
  real ppm;
  real timing_error;
  longint unsigned symbol = 0;
  int code_line[LoopDelay];
  real symbols[2*IsiSpan+1];
  bit silent = 1'b0;
  int noise_seed = 7;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LoopDelay; i++) code_line[i] <= int'(cfg.phase_code);
      ted_valid <= 1'b0;
    end else begin
      real y;
      real delta;
      y = 0.0;
      for (int i = 2 * IsiSpan; i > 0; i--) symbols[i] = symbols[i-1];
      symbols[0] = ($urandom_range(0, 1) == 1) ? Level : -Level;
      delta = wrap_ui(real'(code_line[LoopDelay-1]) / 1024.0 - PhaseStart - ppm * real'(symbol));
      // symbols[IsiSpan] is the symbol being sampled, higher indices are older
      for (int k = -IsiSpan; k <= IsiSpan; k++) y += symbols[IsiSpan+k] * pulse(real'(k) + delta);
      y += NoiseRms * real'($dist_normal(noise_seed, 0, 1000)) / 1000.0;
      timing_error <= delta;
      // A silent partner leaves noise, and the equalizer still slices it
      if (silent) y = 3.0 * NoiseRms * real'($dist_normal(noise_seed, 0, 1000)) / 1000.0;
      ted_sample   <= (SOFT_W + 3)'($rtoi(y * 128.0));
      ted_decision <= (y >= 0.0) ? (PAM_W + 2)'(9) : -(PAM_W + 2)'(9);
      ted_valid    <= 1'b1;
      for (int i = LoopDelay - 1; i > 0; i--) code_line[i] <= code_line[i-1];
      code_line[0] <= int'(phase_code);
      symbol <= symbol + 1;
    end
  end

  // TIME BASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
    end else begin
      timebase.sym_en    <= 1'b1;
      timebase.cycle     <= timebase.cycle + 1'b1;
      timebase.blk_start <= (timebase.cycle == 7'd63);
    end
  end

  // HELPERS
  task automatic run_symbols(int count, output real mean, output real rms);
    real sum = 0.0;
    real sum_sq = 0.0;
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      sum += timing_error;
      sum_sq += timing_error * timing_error;
    end
    mean = sum / count;
    rms  = $sqrt(sum_sq / count);
  endtask

  // WATCHDOG
  initial begin
    #((AcquireSymbols + TrackSymbols + 4 * HoldSymbols + 1000) * 2.5ns);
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

    if (!$value$plusargs("ppm=%f", ppm)) ppm = 200.0;
    ppm = ppm * 1e-6;
    freq_expect = ppm * 1024.0 * 1048576.0;

    ctl = '0;
    cfg = '0;
    ctl.tim_mode = TIM_OFF;
    ctl.tim_kp = 5'd9;
    ctl.tim_ki = 5'd21;
    cfg.phase_code = 10'd300;
    cfg.lock_threshold = 16'd2048;  // about 2 ppm per window
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // Master mode holds the programmed code
    if (phase_code !== 10'd300 || lock !== 1'b0) begin
      $error("TIM_OFF: code %0d lock %b", phase_code, lock);
      errors++;
    end

    // Acquisition
    ctl.tim_mode = TIM_ACQUIRE;
    run_symbols(AcquireSymbols, mean, rms);
    $display("acquire: freq %0d (expected %0.0f), lock %b, error mean %.4f rms %.4f UI", freq,
             freq_expect, lock, mean, rms);
    if (lock !== 1'b1) begin
      $error("no frequency lock after acquisition");
      errors++;
    end

    // Tracking with the tracking gains
    ctl.tim_mode = TIM_TRACK;
    ctl.tim_kp   = 5'd10;
    ctl.tim_ki   = 5'd23;
    run_symbols(TrackSymbols, mean, rms);
    $display("track: freq %0d, error mean %.4f rms %.4f UI", freq, mean, rms);
    if (rms > MaxTrackRms || mean > MaxTrackMean || mean < -MaxTrackMean) begin
      $error("tracking error too large");
      errors++;
    end
    if ($itor(
            freq
        ) - freq_expect > FreqTolerance || $itor(
            freq
        ) - freq_expect < -FreqTolerance) begin
      $error("frequency term %0d is not the offset %0.0f", freq, freq_expect);
      errors++;
    end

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

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

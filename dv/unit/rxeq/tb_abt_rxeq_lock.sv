// Testbench of the lock detector behind a training DFE, on a trained channel, a forced lock, inverted decisions, an FFE with taps of both signs and an untrained pair.
module tb_abt_rxeq_lock;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;

  localparam int Window = 2 ** LOCK_WINDOW_SHIFT;
  localparam int Windows = 6;
  localparam int UntrainedRunWindows = 12;  // room for two restarts after the drop of run
  localparam int Warmup = 2048;  // advances before the detector runs
  localparam int DropAt = Warmup + 2 * Window + 1000;  // run low for a few cycles here
  localparam int YLag = 3;  // advances from taking y_i to the detector taking it
  localparam int DecLag = 2;  // advances from taking y_i to its decision on decision_o
  localparam int LevelUnit = 2 ** FFE_Y_FRAC;
  localparam int CoefUnit = 2 ** THP_COEF_FRAC;
  localparam int YDrop = FFE_Y_FRAC - LOCK_Y_FRAC;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4 * (Warmup + UntrainedRunWindows * Window + 64) + 1000) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // DESIGN
  // The DFE, MSE and detector of one pair, connected as in the equalizer.
  logic adv = 1'b0;
  logic primed = 1'b0;
  logic init = 1'b1;
  logic load = 1'b0;
  logic adapt = 1'b0;
  logic run = 1'b0;
  logic valid_q = 1'b0;
  logic signed [FFE_Y_W-1:0] y = '0;
  logic [DFE_TAPS-1:0][THP_COEF_W-1:0] load_taps = '0;
  logic [DFE_TAPS-1:0][THP_COEF_W-1:0] taps;
  logic signed [ERR_W-1:0] err;
  logic decision;
  logic signed [FFE_Y_W-1:0] y_late;
  logic [MSE_W-1:0] mse;
  logic [MSE_W-1:0] mse_lt;
  logic [MSE_W-1:0] mse_block;
  logic signed [LOCK_Y_W-1:0] corr;
  logic corr_valid;
  logic lock;
  logic invert;
  bit cable;  // the cable swaps the pair, the detector's expected sign
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps = '0;

  abt_rxeq_dfe u_dfe (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .adv_i         (adv),
      .primed_i      (primed),
      .y_i           (y),
      .init_i        (init),
      .load_i        (load),
      .load_taps_i   (load_taps),
      .adapt_i       (adapt),
      .mu_i          (5'd11),
      .mod_fire_i    (1'b0),
      .mod_clear_i   (1'b1),
      .mod_active_o  (),
      .soft_o        (),
      .code_o        (),
      .err_o         (err),
      .ted_sample_o  (),
      .ted_decision_o(),
      .decision_o    (decision),
      .y_late_o      (y_late),
      .taps_o        (taps)
  );

  always_ff @(posedge clk) valid_q <= adv && primed;

  abt_rxeq_mse u_mse (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid_q),
      .clear_i  (1'b0),
      .err_i    (err),
      .hold_lt_i(1'b0),
      .mse_o    (mse),
      .mse_lt_o (mse_lt),
      .mse_block_o(mse_block)
  );

  abt_rxeq_lock u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .run_i       (run),
      .adv_i       (adv),
      .y_i         (y_late),
      .decision_i  (decision),
      .mse_i       (mse),
      .taps_i      (ffe_taps),
      .pinned_i    (1'b0),
      .inverted_i  (cable),
      .corr_o      (corr),
      .corr_valid_o(corr_valid),
      .lock_o      (lock),
      .invert_o    (invert)
  );

  // STIMULUS
  // Trained: the partner's PAM2 through post-cursors that the DFE taps cancel, as behind a
  // converged FFE. Forced: a line with noise alone behind an FFE that has collapsed, and a DFE
  // whose last tap repeats the decision 24 symbols back, so the pair sees a random-looking
  // PAM2 sequence that it makes itself at a low MSE. Inverted: the trained channel with the
  // line and the FFE taps negated, so every decision is the partner's symbol inverted. Untrained:
  // a line of loud noise alone behind a DFE that starts at zero, so the decisions follow nothing
  // and the clipped error keeps the MSE near 0 dB. Cable:
  // the cable swaps the pair and software says so, so the FFE taps of a pair that decides right
  // are negated, and with inverted as well the line is negated behind positive taps.
  localparam real Cursor[5] = '{1.0, 0.45, 0.2, -0.1, 0.05};

  abt_rand_pkg::abt_rand symbols = new("partner");
  abt_rand_pkg::abt_rand noise = new("noise");

  bit forced;
  bit untrained;
  bit inverted;
  int windows_run;
  int ratio;  // lead of the negative tap over the main tap in thousandths, 0 for the usual FFE
  bit turn_due;  // the bench's own reading of the taps
  int invert_seen = 0;
  bit slow;
  int errors = 0;
  int sent[$];  // partner level of each advance, trained mode
  int y_log[$];  // y_i of each advance
  int dec_log[$];  // decision_o after each advance
  int lock_seen = 0;
  int windows_seen = 0;
  int wrong = 0;
  real noise_rms;

  function automatic int y_of(int n);
    real value;
    value = noise.gaussian() * noise_rms;
    if (!forced && !untrained) begin
      for (int k = 0; k < 5; k++) begin
        if (n - k >= 0) value += (inverted ? -Cursor[k] : Cursor[k]) * real'(sent[n-k]);
      end
    end
    return int'($floor(value * LevelUnit + 0.5));
  endfunction

  // POLARITY OF THE TAPS
  // Largest magnitude of each sign, and a turn when the unexpected sign leads by over a quarter.
  function automatic bit taps_turn();
    int positive = 0;
    int negative = 0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      int value = int'($signed(ffe_taps[k]));
      if (value > positive) positive = value;
      if (-value > negative) negative = -value;
    end
    return cable ? (positive > negative + negative / 4)
                 : (negative > positive + positive / 4);
  endfunction

  // REFERENCE WINDOW
  // The bench pairs each y with the decision of its own symbol from its own records and forms
  // the window mean in the detector's format.
  longint ref_sum = 0;
  int ref_count = 0;
  int ref_mean = 0;
  bit ref_lock = 0;
  bit ref_invert = 0;
  int ref_untrained = 0;  // window ends in a row at the MSE of an untrained pair
  bit ref_ready = 0;

  task automatic advance(input int n);
    y   = FFE_Y_W'(y_of(n));
    adv = 1'b1;
    @(posedge clk);
    #0.1ns;
    y_log.push_back(int'(y));
    dec_log.push_back(decision ? 9 : -9);
  endtask

  initial begin
    int n;
    forced = $test$plusargs("forced");
    untrained = $test$plusargs("untrained");
    windows_run = untrained ? UntrainedRunWindows : Windows;
    inverted = $test$plusargs("inverted");
    cable = $test$plusargs("cable");
    // main tap and one post-cursor tap of the FFE, s1.14
    ffe_taps[FFE_MAIN] = FFE_COEF_W'((inverted != cable) ? -14746 : 14746);
    ffe_taps[FFE_MAIN+1] = FFE_COEF_W'((inverted != cable) ? 3277 : -3277);
    // Ambiguous: a main tap of 0.75 on a pair that decides right and a tap three positions
    // later of the other sign and ratio thousandths of its size, as early in EQ.
    if (!$value$plusargs("ratio=%d", ratio)) ratio = 0;
    if (ratio != 0) begin
      ffe_taps[FFE_MAIN] = FFE_COEF_W'(cable ? -12288 : 12288);
      ffe_taps[FFE_MAIN+1] = '0;
      ffe_taps[FFE_MAIN+3] = FFE_COEF_W'((cable ? 12288 : -12288) * ratio / 1000);
    end
    turn_due = taps_turn();
    slow = $test$plusargs("rate2g5");
    noise_rms = untrained ? 8.0 : (forced ? 0.3 : 0.05);

    // The reset falls after time zero, so every asynchronous clear sees its edge.
    #1ns;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init = 1'b0;
    load = 1'b1;
    for (int k = 0; k < DFE_TAPS; k++) begin
      real tap;
      tap = forced ? ((k == DFE_TAPS - 1) ? -1.0 : 0.0) : ((k < 4) ? Cursor[k+1] : 0.0);
      load_taps[k] = THP_COEF_W'(int'(tap * CoefUnit));
    end
    @(negedge clk);
    load = 1'b0;

    for (n = 0; n < Warmup + windows_run * Window + 64; n++) begin
      int level;
      level = (symbols.range(1) != 0) ? 9 : -9;
      sent.push_back(level);
      primed = (n >= 64);
      adapt  = (n >= 128);
      run    = (n >= Warmup) && !(n >= DropAt && n < DropAt + 8);
      @(negedge clk);
      if (slow) begin
        adv = 1'b0;
        @(negedge clk);
      end
      advance(n);
      @(negedge clk);
      adv = 1'b0;
    end
    adv = 1'b0;
    repeat (8) @(negedge clk);

    $display("%0d windows, %0d lock pulses, %0d inversions, %0d wrong decisions", windows_seen,
             lock_seen, invert_seen, wrong);
    if (forced && lock_seen == 0) begin
      $error("forced lock was not detected");
      errors++;
    end
    if (untrained && lock_seen != 2) begin
      $error("%0d restarts of the untrained pair, expected 2", lock_seen);
      errors++;
    end
    if (ratio != 0 && turn_due != (ratio > 1250)) begin
      $error("the taps of ratio %0d read as turn %0b", ratio, turn_due);
      errors++;
    end
    if (turn_due != (invert_seen == windows_seen) || (!turn_due && invert_seen != 0)) begin
      $error("%0d inversions reported in %0d windows", invert_seen, windows_seen);
      errors++;
    end
    if (!forced && !untrained && lock_seen != 0) begin
      $error("lock reported on a trained channel");
      errors++;
    end
    if (windows_seen != windows_run - 1) begin
      $error("%0d windows ended, expected %0d", windows_seen, windows_run - 1);
      errors++;
    end
    $display("%0d block MSE values checked", blocks_checked);
    if (blocks_checked < 100) begin
      $error("%0d block MSE values checked, expected at least 100", blocks_checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

  // CHECKS
  // At every advance edge with run high the detector takes the y of YLag advances back with
  // that symbol's decision. The reference uses the partner's level in trained mode.
  always @(posedge clk) begin
    if (rst_n && adv) begin
      int index;
      index = y_log.size() - YLag;
      if (!run) begin
        ref_sum       = 0;
        ref_count     = 0;
        ref_untrained = 0;
      end else if (index >= 0) begin
        int level;
        bit stuck;
        level = (forced || untrained) ? dec_log[index+DecLag]
            : (inverted ? -sent[index] : sent[index]);
        if (!forced && !untrained && dec_log[index+DecLag] != level && index > Warmup / 2) wrong++;
        ref_sum += (level > 0) ? longint'(y_log[index] >>> YDrop) : -longint'(y_log[index] >>> YDrop);
        ref_count++;
        if (ref_count == Window) begin
          ref_mean = int'(ref_sum >>> LOCK_WINDOW_SHIFT);
          stuck = (mse >= 16'hC000) && (ref_untrained == 3);
          ref_untrained = (mse >= 16'hC000 && !stuck) ? ref_untrained + 1 : 0;
          ref_lock = ((ref_mean < LOCK_CORR_MIN) && (mse < LOCK_MSE_MAX)) || stuck;
          ref_invert = turn_due && !ref_lock && (mse < LOCK_MSE_MAX);
          ref_ready = 1;
          ref_sum = 0;
          ref_count = 0;
        end
      end
    end
  end

  // BLOCK MSE
  // Every 64 errors the block MSE must equal the mean of their squares, each error clipped
  // to just under one level and squared to u0.16 by dropping 6 bits, from the cycle after the
  // square of the 64th error is registered.
  longint block_sum = 0;
  int block_count = 0;
  int block_due = 0;
  int blocks_checked = 0;
  logic [MSE_W-1:0] block_expected;

  always @(posedge clk) begin
    if (rst_n && valid_q) begin
      longint magnitude;
      magnitude = (err > 2047) ? 2047 : ((err < -2047) ? 2047 : (err < 0 ? -err : err));
      block_sum += (magnitude * magnitude) >> 6;
      block_count++;
      if (block_count == BLOCK_LEN) begin
        block_expected = MSE_W'(block_sum / BLOCK_LEN);
        block_due = 2;
        block_sum = 0;
        block_count = 0;
      end
    end
  end

  always @(negedge clk) begin
    if (block_due > 0 && --block_due == 0) begin
      blocks_checked++;
      if (mse_block !== block_expected) begin
        $error("block MSE 0x%04h, reference 0x%04h, block %0d", mse_block, block_expected,
               blocks_checked);
        errors++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && lock) lock_seen++;
    if (rst_n && invert) invert_seen++;
    if (rst_n && corr_valid) begin
      windows_seen++;
      $display(
          "window %0d: mean of y a %0.2f levels (reference %0.2f), MSE %0.1f dB, lock %0b, invert %0b",
          windows_seen, real'(corr) / 16.0, real'(ref_mean) / 16.0, 10.0 * $log10
          ((real'(mse) + 0.5) / 65536.0), lock, invert);
      if (!ref_ready || int'(corr) != ref_mean || lock != ref_lock || invert != ref_invert) begin
        $error("window %0d: mean %0d lock %0b invert %0b, reference %0d lock %0b invert %0b",
               windows_seen, corr, lock, invert, ref_mean, ref_lock, ref_invert);
        errors++;
      end
      if (!forced && !untrained && corr < LOCK_Y_W'(8 * 16)) begin
        $error("trained window mean %0.2f levels, under 8", real'(corr) / 16.0);
        errors++;
      end
      if (forced && (corr > LOCK_Y_W'(16) || corr < -LOCK_Y_W'(16))) begin
        $error("forced window mean %0.2f levels, beyond one level", real'(corr) / 16.0);
        errors++;
      end
      if (untrained && (corr < LOCK_Y_W'(LOCK_CORR_MIN) || mse < 16'hC000)) begin
        $error("untrained window mean %0.2f levels, MSE 0x%04h, not beyond the own-decision check",
               real'(corr) / 16.0, mse);
        errors++;
      end
      ref_ready = 0;
    end else if (rst_n && (lock || invert)) begin
      $error("lock or inversion outside a window end");
      errors++;
    end
  end

endmodule

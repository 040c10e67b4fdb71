// Testbench of the equalizer taps over the pipeline restarts of LISTEN and AGC, seen at the ports.
module tb_abt_rxeq_keep;

  import abt_pkg::*;

  localparam int MainTap = abt_rxeq_pkg::FFE_MAIN;
  localparam int TrainSymbols = 12000;
  localparam int Level = 4608;  // 9 levels at the equalizer input, which carries a quarter
  localparam int Noise = 64;
  localparam int Settle = 8;  // cycles from a restart to the taps it sets
  localparam logic [MSE_W-1:0] UntrainedMse = MSE_W'(16'hC000);  // -1.25 dB

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 80000) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // TIME BASE
  timebase_t timebase;
  ctl_t ctl;
  cfg_t cfg;

  initial timebase = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
    end else begin
      timebase.cycle     <= (int'(timebase.cycle) == BLOCK_LEN - 1) ? '0 : timebase.cycle + 1'b1;
      timebase.blk_start <= (int'(timebase.cycle) == BLOCK_LEN - 1);
      timebase.sym_en    <= 1'b1;
      timebase.rate      <= RATE_5G;
      if (int'(timebase.cycle) == BLOCK_LEN - 1) timebase.epoch <= timebase.epoch + 1'b1;
    end
  end

  // STIMULUS
  // PAM2 through one post-cursor of half the main cursor on every pair, so the DFE learns a
  // first tap and the FFE moves off the unit impulse. A pair marked silent gets loud noise
  // alone, so it cannot train and its MSE stays near 0 dB.
  localparam int LoudNoise = 8 * 512;  // 8 levels rms
  abt_rand_pkg::abt_rand draws = new("pair_symbols");
  logic [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq_sample;
  int last_symbol[NUM_PAIRS];
  bit [NUM_PAIRS-1:0] silent = '0;

  initial begin
    eq_sample = '0;
    foreach (last_symbol[p]) last_symbol[p] = 1;
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int symbol;
      int noise;
      real loud;
      symbol = (draws.range(1) != 0) ? 1 : -1;
      noise  = int'(draws.range(2 * Noise)) - Noise;
      loud   = draws.gaussian() * real'(LoudNoise);
      if (silent[p]) eq_sample[p] <= EQ_IN_W'(int'(loud));
      else eq_sample[p] <= EQ_IN_W'(Level * symbol + (Level / 2) * last_symbol[p] + noise);
      last_symbol[p] = symbol;
    end
  end

  // DESIGN
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse;

  abt_rxeq u_rxeq (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .timebase_i        (timebase),
      .ctl_i             (ctl),
      .cfg_i             (cfg),
      .eq_i              (eq_sample),
      .eq_valid_i        (timebase.sym_en),
      .rx_precode_i      (1'b0),
      .rx_strobe_i       (1'b0),
      .soft_o            (),
      .code_o            (),
      .sym_valid_o       (),
      .slicer_err_o      (),
      .slicer_err_valid_o(),
      .ted_sample_o      (),
      .ted_decision_o    (),
      .ted_valid_o       (),
      .modulo_active_o   (),
      .mse_o             (mse),
      .mse_lt_o          (),
      .mse_block_o       (),
      .dfe_taps_o        (dfe_taps),
      .ffe_taps_o        (ffe_taps),
      .ffe_load_i        (1'b0),
      .ffe_load_taps_i   ('0),
      .start_done_o      ()
  );

  // CHECKS
  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  function automatic logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] unit_impulse();
    logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps = '0;
    taps[MainTap] = FFE_COEF_W'(1 << FFE_COEF_FRAC);
    return taps;
  endfunction

  function automatic bit restarted(int p);
    return ffe_taps[p] == unit_impulse() && dfe_taps[p] == '0;
  endfunction

  // STATES
  // One cycle of state entry with the pipeline restart, then the state with its adaptation.
  task automatic enter(input seq_state_e state, input role_e role, input tim_mode_e tim_mode,
                       input bit adapt);
    @(negedge clk);
    ctl.state        = state;
    ctl.role         = role;
    ctl.tim_mode     = tim_mode;
    ctl.ffe_adapt    = 1'b0;
    ctl.dfe_adapt    = 1'b0;
    ctl.pipe_restart = state inside {ST_LISTEN, ST_AGC};
    @(negedge clk);
    ctl.pipe_restart = 1'b0;
    ctl.ffe_adapt    = adapt;
    ctl.dfe_adapt    = adapt;
  endtask

  logic signed [THP_COEF_W-1:0] dfe_first[2];  // first DFE taps of pairs 0 and 1, for the note
  logic signed [FFE_COEF_W-1:0] ffe_next;

  // Trains every pair and checks that each one has left the restart taps, so that a kept and a
  // restarted pair differ at the ports. The LMS updates in flight land before the taps are read.
  task automatic train(input string where);
    repeat (TrainSymbols) @(negedge clk);
    ctl.ffe_adapt = 1'b0;
    ctl.dfe_adapt = 1'b0;
    repeat (Settle) @(negedge clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(ffe_taps[p] != unit_impulse() && dfe_taps[p][0] != '0, $sformatf(
            "pair %0d: taps still those of a restart after training in %s", p, where));
    end
    dfe_first[0] = dfe_taps[0][0];
    dfe_first[1] = dfe_taps[1][0];
    ffe_next = ffe_taps[0][MainTap+1];
    $display("after %s: pair 0 DFE tap 0 %0d, FFE tap %0d %0d; pair 1 DFE tap 0 %0d", where,
             dfe_first[0], MainTap + 1, ffe_next, dfe_first[1]);
  endtask

  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_before;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_before;

  initial begin
    rst_n = 1'b0;
    ctl = '0;
    cfg = '0;
    cfg.rate = RATE_5G;
    ctl.rate = RATE_5G;
    ctl.state = ST_IDLE;
    ctl.tim_mode = TIM_OFF;
    ctl.mu_ffe = 5'd10;
    ctl.mu_dfe = 5'd10;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    // The data registers have no reset, so the pipeline fills in IDLE first.
    repeat (400) @(negedge clk);

    // A slave trains in LISTEN and keeps those taps into AGC.
    cfg.role = ROLE_SLAVE;
    enter(ST_LISTEN, ROLE_SLAVE, TIM_ACQUIRE, 1'b1);
    train("a slave's LISTEN");
    ffe_before = ffe_taps;
    dfe_before = dfe_taps;
    enter(ST_AGC, ROLE_SLAVE, TIM_HOLD_FREQ, 1'b0);
    repeat (Settle) @(negedge clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(ffe_taps[p] == ffe_before[p] && dfe_taps[p] == dfe_before[p], $sformatf(
            "pair %0d: a slave's entry to AGC changed the taps of LISTEN", p));
    end

    // A fallback to LISTEN restarts every pair.
    enter(ST_TIMING, ROLE_SLAVE, TIM_PHASE, 1'b1);
    train("a slave's TIMING");
    enter(ST_LISTEN, ROLE_SLAVE, TIM_ACQUIRE, 1'b0);
    repeat (Settle) @(negedge clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(restarted(p), $sformatf("pair %0d: not restarted on a slave's entry to LISTEN", p));
    end

    // A pair that did not train in LISTEN restarts on a slave's entry to AGC, except the pinned
    // pair A. Pairs 0 and 2 get noise alone, and their MSE must show it before the entry.
    silent = 4'b0101;
    enter(ST_LISTEN, ROLE_SLAVE, TIM_ACQUIRE, 1'b1);
    train("a slave's LISTEN with pairs 0 and 2 on noise");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("pair %0d: MSE 0x%04h before the entry to AGC", p, mse[p]);
      check(silent[p] == (mse[p] >= UntrainedMse), $sformatf(
            "pair %0d: MSE 0x%04h does not show whether the pair trained", p, mse[p]));
    end
    ffe_before = ffe_taps;
    dfe_before = dfe_taps;
    enter(ST_AGC, ROLE_SLAVE, TIM_HOLD_FREQ, 1'b0);
    repeat (Settle) @(negedge clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (silent[p] && p != 0) begin
        check(restarted(p), $sformatf(
              "pair %0d: untrained in LISTEN, not restarted on a slave's entry to AGC", p));
      end else begin
        check(ffe_taps[p] == ffe_before[p] && dfe_taps[p] == dfe_before[p], $sformatf(
              "pair %0d: a slave's entry to AGC changed the taps of LISTEN", p));
      end
    end
    silent = '0;

    // A master restarts every pair on entry to AGC.
    cfg.role = ROLE_MASTER;
    enter(ST_TIMING, ROLE_MASTER, TIM_OFF, 1'b1);
    train("a master's TIMING");
    enter(ST_AGC, ROLE_MASTER, TIM_OFF, 1'b0);
    repeat (Settle) @(negedge clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(restarted(p), $sformatf("pair %0d: not restarted on a master's entry to AGC", p));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

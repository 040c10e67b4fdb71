// Top-level tests of register writes during training and of a capture right after a restore.
package abt_top_review_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;
  import abt_top_corner_tests_pkg::*;

  localparam int BLOCK_CYCLES = 64;  // 5G
  localparam int REGEAR_BLOCKS = 16;  // re-convergence gear after a restore
  localparam int ELAPSED_BLOCKS = 100;  // spent in ECHO or NEXT before the write
  localparam int AGC_ELAPSED_BLOCKS = 20;
  localparam logic [31:0] SHORT_DURATIONS = 32'h0101_0000;  // DUR0 and DUR1 of one unit each

  task automatic run(abt_env env, string name);
    case (name)
      "gear_write":
      fork
        gear_write(env);
      join
      "capture_in_gear":
      fork
        capture_in_gear(env);
      join
      default: fail({"unknown test ", name});
    endcase
  endtask

  // A write that shortens the schedule of the running state below the blocks
  // already spent in it. The sequencer tests the condition with the value it
  // finds at the next block end, so the state ends there.
  task automatic shorten(input abt_env env, input seq_state_e state, input seq_state_e next,
                         input logic [15:0] addr, input logic [31:0] value, input int elapsed,
                         output bit ok);
    longint written;
    env.symbols(longint'(elapsed) * BLOCK_LEN);
    if (env.line_vif.link_state != state) begin
      fail($sformatf(
           "%s left after fewer than %0d blocks, state is %0d",
           state.name(),
           elapsed,
           env.line_vif.link_state
           ));
      ok = 0;
      return;
    end
    env.write(addr, value);
    written = env.cycles;
    env.wait_state(next, 2 * BLOCK_CYCLES, ok);
    if (ok) begin
      note($sformatf(
           "%s entered %0d cycles after the write of 0x%08h to 0x%04h",
           next.name(),
           env.cycles - written,
           value,
           addr
           ));
    end else begin
      fail({state.name(), " did not end within two blocks of a write that shortened it"});
    end
  endtask

  // Master at 5G on the 100 m channel with every register at reset but MODE
  task automatic gear_write(abt_env env);
    bit ok;
    logic [31:0] value;
    if (!env.use_channel("ref100m", "5g")) begin
      fail("channel ref100m_5g not found");
      return;
    end
    env.start();
    env.reset_both();
    env.write(REG_MODE, 32'h0000_0800);
    env.partner.mode = PARTNER_SILENT;
    env.partner.data_from = -1;
    env.source.switch_at = -1;
    env.source.stop_at = -1;
    env.sink.announce_at = -1;
    env.command(CMD_START);
    env.wait_state(ST_AGC, 8 * BLOCK_CYCLES, ok);
    if (!ok) return;

    // AGC_BLOCKS from 64 to 8 after 20 blocks of AGC
    env.read(REG_LIMIT, value);
    value[23:16] = 8'd8;
    shorten(env, ST_AGC, ST_ECHO, REG_LIMIT, value, AGC_ELAPSED_BLOCKS, ok);
    if (!ok) return;

    // ECHO and NEXT schedules from 512 and 1,024 blocks to 32 after 100 blocks
    env.read(REG_GEAR + 16'(4 * GEAR_ECHO), value);
    value[31:16] = SHORT_DURATIONS[31:16];
    shorten(env, ST_ECHO, ST_NEXT, REG_GEAR + 16'(4 * GEAR_ECHO), value, ELAPSED_BLOCKS, ok);
    if (!ok) return;
    env.read(REG_GEAR + 16'(4 * GEAR_NEXT), value);
    value[31:16] = SHORT_DURATIONS[31:16];
    shorten(env, ST_NEXT, ST_SILENT, REG_GEAR + 16'(4 * GEAR_NEXT), value, ELAPSED_BLOCKS, ok);
  endtask

  // A capture commanded in the first block of DATA after a fast retrain. Its
  // boundary falls inside the re-convergence gear, and its freeze outlasts the
  // gear. The MSE must still come back within 1 dB of its value before the
  // request within 4,096 symbols, with no symbol error, and the capture must
  // leave a valid snapshot.
  task automatic capture_in_gear(abt_env env);
    string              channel;
    bit                 slow;
    bit                 ok;
    bit                 valid;
    int                 epoch;
    int                 cycles_per_symbol;
    int unsigned        restores;
    int unsigned        datas;
    longint             entry;
    longint             busy_at;
    longint             entry_strobe;
    logic        [31:0] value;
    real                reg_before        [NUM_PAIRS];
    real                reg_after         [NUM_PAIRS];
    window_t            rx_before;
    window_t            rx_after;
    window_t            rx_entry;
    abt_top_corner_tests_pkg::defaults = 1;
    abt_top_corner_tests_pkg::full_training = 1;
    channel = arg_string("channel", "ref100m");
    slow = slow_rate(arg_string("rate", "2g5"));
    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    cycles_per_symbol = abt_top_corner_tests_pkg::block_cycles / BLOCK_LEN;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.symbols(16 * BLOCK_LEN);
    measure_mse(env, RECOVERY_SYMBOLS, reg_before, rx_before);

    // fast retrain, then a capture command in the first block of DATA
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    void'(retrain_soon(env));
    wait_entry(env, ST_RESTORE, restores, 3 * abt_top_corner_tests_pkg::block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    entry = env.state_since;
    entry_strobe = env.sink.count;
    env.command(CMD_CAPTURE);

    // the store turns busy in the second cycle of the capture block
    busy_at = -1;
    while (busy_at < 0 && env.cycles < entry + 64 * abt_top_corner_tests_pkg::block_cycles) begin
      env.read(REG_STATUS, value);
      if (value[STATUS_SNAP_BUSY]) busy_at = env.cycles;
    end
    if (busy_at < 0) begin
      fail("no capture started within 64 blocks of DATA");
      return;
    end
    note($sformatf(
         "capture started in DATA block %0d after the restore",
         (busy_at - entry) / abt_top_corner_tests_pkg::block_cycles
         ));
    check(busy_at < entry + REGEAR_BLOCKS * abt_top_corner_tests_pkg::block_cycles,
          "the capture did not start inside the re-convergence gear, so the case was not reached");

    // MSE over symbols 3,072 to 4,095 of DATA against the 4,096 before the request
    while (env.cycles < entry + (RECOVERY_SYMBOLS - 1024) * cycles_per_symbol) begin
      @(negedge env.line_vif.clk);
    end
    rx_entry = rx_window(env, entry_strobe, env.sink.count);
    measure_mse(env, 1024, reg_after, rx_after);
    $display("RESULTS of capture_in_gear (make test), %s at %s with the register defaults",
             channel, rate_name(slow));
    $display("pair  PAIR_MSE before  after  change  slicer MSE before  after  change  errors");
    foreach (reg_before[p]) begin
      real reg_change;
      real rx_change;
      reg_change = db10(reg_after[p]) - db10(reg_before[p]);
      rx_change  = db10(rx_after.mse[p]) - db10(rx_before.mse[p]);
      $display("%4d  %15.2f  %5.2f  %6.2f  %17.2f  %5.2f  %6.2f  %6d", p, db10(reg_before[p]),
               db10(reg_after[p]), reg_change, db10(rx_before.mse[p]), db10(rx_after.mse[p]),
               rx_change, rx_entry.errors[p] + rx_after.errors[p]);
      check(reg_change <= RECOVERY_DB, $sformatf(
            "pair %0d: PAIR_MSE %0.2f dB above its value before the retrain after %0d symbols",
            p,
            reg_change,
            RECOVERY_SYMBOLS
            ));
      check(rx_change <= RECOVERY_DB, $sformatf(
            "pair %0d: slicer MSE %0.2f dB above its value before the retrain after %0d symbols",
            p,
            rx_change,
            RECOVERY_SYMBOLS
            ));
      check(rx_entry.errors[p] == 0 && rx_after.errors[p] == 0, $sformatf(
            "pair %0d: %0d symbol errors in the %0d symbols after the restore",
            p,
            rx_entry.errors[p] + rx_after.errors[p],
            RECOVERY_SYMBOLS
            ));
    end

    // the capture in the gear gives a valid snapshot
    env.read(REG_IRQ_STATUS, value);
    check(value[IRQ_CAPTURE_DONE], "no CAPTURE_DONE for the capture in the gear");
    read_header(env, slow, valid, epoch);
    check(valid, "snapshot header has no mark after the capture in the gear");
    check_recovered(env, entry, "capture in the gear");
  endtask

endpackage

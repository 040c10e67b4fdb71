// Top-level tests of the ordering and command rules of the interface specification.
package abt_top_spec_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;
  import abt_top_corner_tests_pkg::*;

  localparam int AGC_BLOCKS_FAST = 8;  // LIMIT.AGC_BLOCKS of the control-path settings
  localparam int GEAR_BLOCKS_FAST = 32;  // DUR0 + DUR1 of one unit each, 16 blocks a unit
  localparam int MIN_HOLD_5G = 6;
  localparam int MIN_HOLD_2G5 = 4;
  localparam int STATUS_FREEZE_LSB = 20;
  localparam logic [31:0] STATUS_MODES = 32'h0000_0F30;  // RATE, ROLE and ECHO_PARTS in use

  int valid_errors;  // cycles with pcs_rx_valid_o other than two cycles after the state

  task automatic run(abt_env env, string name);
    abt_top_corner_tests_pkg::defaults = 0;
    abt_top_corner_tests_pkg::full_training = 0;
    abt_top_corner_tests_pkg::echo_parts = arg_int("parts", NUM_ECHO_PARTS);
    case (name)
      "spec_restore_request":
      fork
        restore_request(env);
      join
      "spec_mode_change":
      fork
        mode_change(env);
      join
      "spec_snap_valid":
      fork
        snap_valid(env);
      join
      "spec_commands":
      fork
        commands_ignored(env);
      join
      "spec_capture_rules":
      fork
        capture_rules(env);
      join
      "spec_freeze_rules":
      fork
        freeze_rules(env);
      join
      "spec_check_freeze_limit":
      fork
        check_freeze_limit(env);
      join
      "spec_stop_rules":
      fork
        stop_rules(env);
      join
      "spec_training_modes":
      fork
        training_modes(env);
      join
      "spec_irq_rules":
      fork
        irq_rules(env);
      join
      "spec_announce":
      fork
        announce_rules(env);
      join
      "spec_capture_tail":
      fork
        capture_tail(env);
      join
      "spec_slave_proceed":
      fork
        slave_proceed(env);
      join
      "spec_window_rules":
      fork
        window_rules(env);
      join
      default: fail({"unknown test ", name});
    endcase
    check(valid_errors == 0, $sformatf(
          "pcs_rx_valid_o differed in %0d cycles from link_state_o two cycles earlier",
          valid_errors));
  endtask

  // RX VALID AGAINST THE STATE
  // pcs_rx_valid_o rises two cycles after link_state_o enters DATA and falls two cycles after
  // it leaves, so in every cycle it equals the state of two cycles before being DATA.
  task automatic watch_valid(abt_env env);
    logic [3:0] one_back;
    logic [3:0] two_back;
    int         since_reset;
    since_reset = 0;
    forever begin
      @(negedge env.line_vif.clk);
      if (env.line_vif.rst_n !== 1'b1) begin
        since_reset = 0;
        if (env.line_vif.rx_valid === 1'b1) begin
          valid_errors++;
          if (valid_errors <= 4) fail("pcs_rx_valid_o high during reset");
        end
      end else begin
        since_reset++;
        if (since_reset > 3 && env.line_vif.rx_valid !== (two_back == ST_DATA)) begin
          valid_errors++;
          if (valid_errors <= 4) begin
            fail($sformatf(
                 "pcs_rx_valid_o %b in cycle %0d, link_state_o was %0d two cycles earlier",
                 env.line_vif.rx_valid, env.cycles, two_back));
          end
        end
      end
      two_back = one_back;
      one_back = env.line_vif.link_state;
    end
  endtask

  // LINK HELPERS
  // Control-path link of the corner tests, trained to DATA with the rx_valid monitor running.
  task automatic link_up(input abt_env env, input bit slow, input logic [15:0] restore_margin,
                         output bit ok);
    fork
      watch_valid(env);
    join_none
    setup(env, arg_string("channel", "short10m"), slow, restore_margin, ok);
  endtask

  // The same start without the training, for tests that drive the training themselves.
  task automatic start_link(input abt_env env, input bit slow, output bit ok);
    block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    ok = env.use_channel(arg_string("channel", "short10m"), rate_name(slow));
    if (!ok) return;
    fork
      watch_valid(env);
    join_none
    env.start();
    env.reset_both();
  endtask

  // First cycle from now on with irq_o at the level, -1 if none within max_cycles.
  task automatic wait_level(input abt_env env, input bit level, input int max_cycles,
                            output longint at);
    at = -1;
    for (int i = 0; i < max_cycles; i++) begin
      if (env.line_vif.irq === level) begin
        at = env.cycles;
        return;
      end
      @(negedge env.line_vif.clk);
    end
  endtask

  function automatic bit rate_arg();
    return arg_string("rate", "5g") != "5g";
  endfunction

  function automatic int min_hold(bit slow);
    return slow ? MIN_HOLD_2G5 : MIN_HOLD_5G;
  endfunction

  // Cycles from the last entry into a state to the next change of state.
  function automatic longint state_length(abt_env env, seq_state_e state);
    for (int i = env.change_state.size() - 2; i >= 0; i--) begin
      if (env.change_state[i] == state) return env.change_cycle[i+1] - env.change_cycle[i];
    end
    return -1;
  endfunction

  task automatic wait_done(input abt_env env, input int max_blocks, output bit done);
    logic   [31:0] value;
    longint        limit;
    limit = env.cycles + longint'(max_blocks) * block_cycles;
    done  = 0;
    while (env.cycles < limit && !done) begin
      env.symbols(BLOCK_LEN);
      env.read(REG_IRQ_STATUS, value);
      done = value[IRQ_CAPTURE_DONE];
    end
  endtask

  task automatic expect_snap_valid(abt_env env, bit valid, string where);
    env.read_expect(REG_STATUS, 32'(valid) << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                    {"STATUS.SNAP_VALID ", where});
  endtask

  task automatic restore_once(input abt_env env, input longint request, output longint entry,
                              output longint length, output bit ok);
    int unsigned restores;
    int unsigned datas;
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    env.retrain_cycle = request;
    wait_entry(env, ST_RESTORE, restores, request - env.cycles + 3 * block_cycles, ok);
    entry = env.state_since;
    length = -1;
    if (ok) wait_entry(env, ST_DATA, datas, 8 * 1536, ok);
    if (ok) length = env.state_since - entry;
  endtask

  // RETRAIN REQUESTS DURING RESTORE
  // Two restores without a request give the length of RESTORE. Further restores take a request
  // by pcs_retrain_i two blocks in, by CMD.RETRAIN about half-way through, by pcs_retrain_i in
  // the last three blocks and in the last cycle of RESTORE. Each must run to its end in the
  // same number of cycles, load its set and stay in DATA, and no request may be carried into
  // DATA, where it would restore again or fall back.
  task automatic restore_request(abt_env env);
    localparam int CASES = 4;
    bit          slow;
    bit          ok;
    int          epoch;
    int unsigned restores;
    int unsigned datas;
    longint      entry;
    longint      length;
    longint      baseline;
    longint      request;
    longint      at;
    string       kind;
    watchdog_limit = 4_000_000;
    slow = rate_arg();
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;

    // the length of RESTORE without a request
    baseline = -1;
    for (int i = 0; i < 2; i++) begin
      env.clk_cycles(8 * block_cycles);
      irq_clear(env);
      restore_once(env, retrain_soon(env), entry, length, ok);
      if (!ok) return;
      note($sformatf("restore %0d without a request: %0d cycles in RESTORE", i, length));
      if (baseline < 0) baseline = length;
      check(length == baseline, $sformatf(
            "RESTORE lasted %0d cycles, the first restore %0d", length, baseline));
      check(length % block_cycles == 0, $sformatf(
            "RESTORE of %0d cycles is not a whole number of blocks", length));
    end

    // requests inside RESTORE
    $display("RESULTS of spec_restore_request at %s: RESTORE lasts %0d cycles without a request",
             rate_name(slow), baseline);
    for (int c = 0; c < CASES; c++) begin
      env.clk_cycles(8 * block_cycles);
      irq_clear(env);
      restores = env.entries[ST_RESTORE];
      datas = env.entries[ST_DATA];
      request = retrain_soon(env);
      wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
      if (!ok) return;
      entry = env.state_since;
      case (c)
        0: begin
          kind = "pcs_retrain_i two blocks into RESTORE";
          at = entry + 2 * block_cycles + longint'(rand_range(block_cycles - 1));
          env.retrain_cycle = at - RETRAIN_PIN_DELAY;
        end
        1: begin
          kind = "CMD.RETRAIN half-way";
          env.clk_cycles(baseline / 2);
          at = env.cycles;
          env.command(CMD_RETRAIN);
        end
        2: begin
          kind = "pcs_retrain_i in the last three blocks of RESTORE";
          at = entry + baseline - 3 * block_cycles + longint'(rand_range(block_cycles - 1));
          env.retrain_cycle = at - RETRAIN_PIN_DELAY;
        end
        default: begin
          kind = "pcs_retrain_i in the last cycle of RESTORE";
          at = entry + baseline - 1;
          env.retrain_cycle = at - RETRAIN_PIN_DELAY;
        end
      endcase
      wait_entry(env, ST_DATA, datas, 8 * 1536, ok);
      if (!ok) return;
      length = env.state_since - entry;
      env.clk_cycles(24 * block_cycles);
      $display("request %0d, %s, %0d cycles into RESTORE: %0d cycles in RESTORE, state %0d 24 blocks into DATA",
               c, kind, at - entry, length, env.line_vif.link_state);
      check(at < entry + length, $sformatf("request %0d came after RESTORE had ended", c));
      check(length == baseline, $sformatf(
            "%s: RESTORE lasted %0d cycles, %0d without a request", kind, length, baseline));
      check(env.entries[ST_RESTORE] == restores + 1, $sformatf(
            "%s: %0d entries to RESTORE, one expected", kind, env.entries[ST_RESTORE] - restores));
      check(env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] == datas + 1, $sformatf(
            "%s: link not in DATA 24 blocks after the restore, state %0d", kind,
            env.line_vif.link_state));
      irq_expect(env, irq_bit(IRQ_RESTORE_DONE) | irq_bit(IRQ_DATA_UP), irq_bit(
                 IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK) | irq_bit(IRQ_MSE_CHECK_FAIL), kind);
    end
  endtask

  // MODE CHANGE AT A RETRAIN REQUEST
  // MODE is written in DATA with the rate, the role or the partition count changed (+change),
  // and with no valid snapshot unless +snapshot=1. With +capture_running=1 the request comes two
  // to three blocks after the boundary of a commanded capture. Nothing may change before the
  // request. The request spends one block in RESTORE, raises RESTORE_REFUSED and FALLBACK, and
  // the link goes to LISTEN in the new mode with no valid snapshot, and a running capture never
  // completes.
  task automatic mode_change(abt_env env);
    bit            slow;
    bit            ok;
    bit            with_snapshot;
    bit            capture_running;
    int            epoch;
    int            old_block;
    longint        command_block;
    longint        boundary;
    int unsigned   restores;
    int unsigned   datas;
    int unsigned   switches;
    string         change;
    logic   [31:0] old_mode;
    logic   [31:0] new_mode;
    logic   [31:0] old_status;
    logic   [31:0] new_status;
    longint        entry;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    change = arg_string("change", "role");
    with_snapshot = arg_int("snapshot", 0) != 0;
    capture_running = arg_int("capture_running", 0) != 0;
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    if (with_snapshot) begin
      capture(env, slow, ok, epoch);
      if (!ok) return;
    end
    expect_snap_valid(env, with_snapshot, "before the request");

    // the new mode, written in DATA
    env.read(REG_MODE, old_mode);
    new_mode = old_mode;
    case (change)
      "rate": new_mode[0] = !old_mode[0];
      "role": new_mode[1] = !old_mode[1];
      "parts": new_mode[11:8] = (old_mode[11:8] == 4'd8) ? 4'd3 : 4'd8;
      default: begin
        fail({"unknown change ", change});
        return;
      end
    endcase
    old_status = 32'(old_mode[0]) << 4 | 32'(old_mode[1]) << 5 | 32'(old_mode[11:8]) << 8;
    new_status = 32'(new_mode[0]) << 4 | 32'(new_mode[1]) << 5 | 32'(new_mode[11:8]) << 8;
    switches = env.rate_switches;
    env.write(REG_MODE, new_mode);
    env.symbols(8 * BLOCK_LEN);
    env.read_expect(REG_STATUS, old_status | 32'h9, STATUS_MODES | 32'hF,
                    "STATUS in DATA after the MODE write");
    check(env.rate_switches == switches, "symbol rate changed on the MODE write");

    // the request
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    if (capture_running) begin
      command_in_block(env, CMD_CAPTURE, command_block, ok);
      if (!ok) return;
      boundary = capture_boundary(command_block);
      env.retrain_cycle = boundary + 2 * block_cycles + longint'(rand_range(block_cycles - 1));
      note($sformatf("capture boundary in cycle %0d, request in cycle %0d", boundary,
                     env.retrain_cycle));
      while (env.cycles < boundary + 4) @(negedge env.line_vif.clk);
      env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_BUSY, 32'h1 << STATUS_SNAP_BUSY,
                      "STATUS.SNAP_BUSY after the capture boundary");
      check(env.cycles < env.retrain_cycle, "STATUS read ran past the request");
    end else begin
      void'(retrain_soon(env));
    end
    wait_entry(env, ST_RESTORE, restores, env.retrain_cycle - env.cycles + 3 * block_cycles, ok);
    if (!ok) return;
    entry = env.state_since;
    old_block = block_cycles;
    wait_fallback(env, 4 * block_cycles, ok);
    if (!ok) return;
    $display("RESULTS of spec_mode_change (%s, %s): %0d cycles in RESTORE, then state %0d",
             change, with_snapshot ? "valid snapshot" : "no valid snapshot",
             env.state_since - entry, env.line_vif.link_state);
    check(env.state_since - entry == old_block, $sformatf(
          "%0d cycles in RESTORE, one block of %0d expected", env.state_since - entry, old_block));
    check_fallback_state(env);
    check(env.entries[ST_DATA] == datas, "DATA entered after a mode change");
    irq_expect(env, irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), irq_bit(
               IRQ_RESTORE_DONE) | irq_bit(IRQ_DATA_UP) | irq_bit(IRQ_TIMEOUT) | irq_bit(
               IRQ_CAPTURE_DONE), {"request with a new ", change});

    // the new mode in use in LISTEN, and the snapshot of the old training invalid
    block_cycles = new_mode[0] ? 2 * BLOCK_LEN : BLOCK_LEN;
    env.symbols(4 * BLOCK_LEN);
    env.read_expect(REG_STATUS, new_status | 32'(ST_LISTEN), STATUS_MODES | 32'hF,
                    "STATUS in LISTEN after the fallback");
    expect_snap_valid(env, 1'b0, "after the fallback into the new mode");
    check(env.tx_slow == new_mode[0], "pcs_tx_strobe_o does not run at the rate in use");
    check(env.rate_switches == switches + (new_mode[0] != old_mode[0]), $sformatf(
          "%0d symbol rate switches after the request", env.rate_switches - switches));
    if (capture_running) begin
      env.symbols(40 * BLOCK_LEN);
      irq_expect(env, '0, irq_bit(IRQ_CAPTURE_DONE), "40 blocks after the aborted capture");
      expect_snap_valid(env, 1'b0, "40 blocks after the aborted capture");
    end
  endtask

  // SNAPSHOT VALIDITY AND RESTART
  // A capture leaves STATUS.SNAP_VALID set, and a stop keeps it while the DFE is held at zero
  // in IDLE. A start clears it on entry to AGC, with the records still readable, and AGC starts
  // from an AGC gain of 1.0 and MSE averages restarted from zero. In the next training a
  // captured set is invalidated by a write of the header's mark word with another value, and the
  // retrain request then falls back without RESTORE. The mark written in LISTEN validates the
  // set, and the entry to AGC invalidates it again and withdraws a THP set armed in LISTEN.
  task automatic snap_valid(abt_env env);
    localparam int SAMPLE_WORDS = 12;
    bit            slow;
    bit            ok;
    int            epoch;
    int unsigned   restores;
    int unsigned   agcs;
    logic   [15:0] addresses[SAMPLE_WORDS];
    logic   [31:0] saved    [SAMPLE_WORDS];
    logic   [31:0] value;
    logic   [31:0] mark_word;
    logic   [31:0] long_term [NUM_PAIRS];
    longint        agc_entry;
    longint        since;
    int            dfe       [NUM_PAIRS][THP_TAPS];
    int            nonzero;
    watchdog_limit = 4_000_000;
    slow = rate_arg();
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    for (int i = 0; i < SAMPLE_WORDS; i++) begin
      addresses[i] = (i < 3) ? snap_addr(HEADER_ROW, i) :
          snap_addr(4 * PAIR_RECORD + int'(rand_range(15)), i % 7);
      env.read(addresses[i], saved[i]);
    end
    mark_word = saved[2];
    env.read_dfe(dfe);
    nonzero = 0;
    foreach (dfe[p, k]) if (dfe[p][k] != 0) nonzero++;
    for (int p = 0; p < NUM_PAIRS; p++) env.read(REG_PAIR + 16'(16 * p + 4), long_term[p]);
    note($sformatf("in DATA: %0d DFE taps not zero, long-term MSE %04h %04h %04h %04h", nonzero,
                   long_term[0][15:0], long_term[1][15:0], long_term[2][15:0], long_term[3][15:0]));
    check(nonzero > 0, "every DFE tap zero in DATA, the restart check below would prove nothing");

    // stop, then a start
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    env.symbols(4 * BLOCK_LEN);
    expect_snap_valid(env, 1'b1, "in IDLE after the stop");
    env.read_dfe(dfe);
    nonzero = 0;
    foreach (dfe[p, k]) if (dfe[p][k] != 0) nonzero++;
    check(nonzero == 0, $sformatf("%0d DFE taps not zero in IDLE", nonzero));
    agcs = env.entries[ST_AGC];
    quiet_partner(env);
    env.command(CMD_START);
    wait_entry(env, ST_AGC, agcs, 4 * block_cycles, ok);
    if (!ok) return;
    agc_entry = env.state_since;
    env.read(REG_STATUS, value);
    note($sformatf("STATUS 0x%08h read %0d cycles after the entry to AGC", value,
                   env.cycles - agc_entry));
    check(value[3:0] == ST_AGC && !value[STATUS_SNAP_VALID],
          "STATUS.SNAP_VALID still set in AGC after the start");

    // the averages gain at most 2^-13 of full scale a symbol from zero, and the gain is 1.0
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read(REG_PAIR + 16'(16 * p + 4), value);
      since = env.cycles - agc_entry;
      check(value[15:0] <= 8 * (since + 16), $sformatf(
            "PAIR_MSE_LT of pair %0d reads 0x%04h %0d cycles into AGC, 0x%04h before the stop",
            p, value[15:0], since, long_term[p][15:0]));
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read_expect(REG_PAIR + 16'(16 * p + 12), 32'h200, '1,
                      $sformatf("AGC gain of pair %0d in AGC after the start", p));
    end
    for (int i = 0; i < SAMPLE_WORDS; i++)
      env.read_expect(addresses[i], saved[i], '1, "snapshot word after the start");

    // the new training, a capture of its own, and the mark overwritten
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    train(env, ok);
    if (!ok) return;
    env.symbols(8 * BLOCK_LEN);
    expect_snap_valid(env, 1'b0, "in the DATA of a new training before its capture");
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.read(snap_addr(HEADER_ROW, 2), mark_word);
    env.write(snap_addr(HEADER_ROW, 2), mark_word ^ 32'h0000_0001);
    expect_snap_valid(env, 1'b0, "after a header write without the mark");
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    void'(retrain_soon(env));
    wait_fallback(env, 4 * block_cycles, ok);
    if (!ok) return;
    check_fallback_state(env);
    check(env.entries[ST_RESTORE] == restores, "RESTORE entered with the snapshot invalidated");
    irq_expect(env, irq_bit(IRQ_FALLBACK), irq_bit(IRQ_RESTORE_DONE) | irq_bit(IRQ_RESTORE_REFUSED
               ) | irq_bit(IRQ_DATA_UP), "request with the snapshot invalidated");

    // the mark written back and a THP set armed in LISTEN, then the proceed
    quiet_partner(env);
    env.symbols(2 * BLOCK_LEN);
    env.write(snap_addr(HEADER_ROW, 2), mark_word);
    expect_snap_valid(env, 1'b1, "after the mark was written in LISTEN");
    env.write(shadow_addr(2, 9), 32'h0000_0321);
    env.command(CMD_THP_COMMIT);
    env.expect_error(1'b1, shadow_addr(2, 9), 32'h0000_0123);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_THP_ARMED, 32'h1 << STATUS_THP_ARMED,
                    "STATUS.THP_ARMED after a commit in LISTEN");
    agcs = env.entries[ST_AGC];
    env.command(CMD_PROCEED);
    wait_entry(env, ST_AGC, agcs, 4 * block_cycles, ok);
    if (!ok) return;
    env.read(REG_STATUS, value);
    check(value[3:0] == ST_AGC && !value[STATUS_SNAP_VALID] && !value[STATUS_THP_ARMED], $sformatf(
          "STATUS 0x%08h in AGC after the proceed, SNAP_VALID and THP_ARMED clear expected", value));
    env.write(shadow_addr(2, 9), 32'h0000_0123);
    env.read_expect(shadow_addr(2, 9), 32'h0000_0123, '1, "shadow word written in AGC");
    env.read_expect(snap_addr(HEADER_ROW, 2), mark_word, '1, "header mark word after the proceed");
    $display("RESULTS of spec_snap_valid at %s: set, kept and cleared as specified",
             rate_name(slow));
  endtask

  // COMMANDS THAT THE STATE DOES NOT USE
  // PROCEED in IDLE and START and PROCEED in every state of a master's training after it, and
  // in DATA with a valid snapshot. The training must walk the normal sequence with AGC, ECHO
  // and NEXT of their programmed lengths, a PROCEED given in NEXT must not end SILENT, and DATA
  // must stay with its snapshot valid.
  task automatic unused_commands(abt_env env, seq_state_e state);
    if (env.line_vif.link_state != state) return;
    env.command(CMD_START);
    env.command(CMD_PROCEED);
    env.write(REG_CMD, (32'h1 << CMD_START) | (32'h1 << CMD_PROCEED));
    note($sformatf("START and PROCEED given in %s", state.name()));
  endtask

  task automatic commands_ignored(abt_env env);
    bit            slow;
    bit            ok;
    int            epoch;
    int            taps     [NUM_PAIRS][THP_TAPS];
    int            dfe      [NUM_PAIRS][THP_TAPS];
    int            first;
    int unsigned   entries  [16];
    longint        silent_at;
    longint        length;
    string         walk;
    seq_state_e    named;
    seq_state_e    expected [$];
    logic   [31:0] value;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    quiet_partner(env);
    for (int p = 0; p < NUM_PAIRS; p++) env.channel.post_cursors(p, taps[p]);
    env.write_shadow(taps);
    env.tx_check.taps = taps;
    env.write(REG_DESKEW, '0);
    env.sink.common_lag = -1;
    first = env.change_state.size();

    // IDLE: PROCEED alone
    env.command(CMD_PROCEED);
    env.symbols(4 * BLOCK_LEN);
    check(env.line_vif.link_state == ST_IDLE, "PROCEED in IDLE left IDLE");

    // AGC, ECHO and NEXT with the partner silent
    env.command(CMD_START);
    wait_in(env, ST_AGC, 4 * block_cycles, ok);
    if (!ok) return;
    env.clk_cycles(block_cycles);
    unused_commands(env, ST_AGC);
    env.symbols(300);
    if (!env.tx_check.aligned && !env.tx_check.align())
      fail("TX path: DAC codes do not follow the bypassed PCS symbols");
    wait_in(env, ST_ECHO, 16 * block_cycles, ok);
    if (!ok) return;
    env.clk_cycles(2 * block_cycles);
    unused_commands(env, ST_ECHO);
    wait_in(env, ST_NEXT, 64 * block_cycles, ok);
    if (!ok) return;
    env.clk_cycles(GEAR_BLOCKS_FAST * block_cycles - 8 * block_cycles);
    unused_commands(env, ST_NEXT);
    wait_in(env, ST_SILENT, 64 * block_cycles, ok);
    if (!ok) return;
    silent_at = env.state_since;

    // SILENT waits for a PROCEED given there
    env.symbols(16 * BLOCK_LEN);
    check(env.line_vif.link_state == ST_SILENT, $sformatf(
          "SILENT left without a PROCEED given in it, state %0d", env.line_vif.link_state));
    env.command(CMD_START);
    env.symbols(2 * BLOCK_LEN);
    check(env.line_vif.link_state == ST_SILENT, "START in SILENT left SILENT");
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(16 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    wait_in(env, ST_TIMING, 4 * block_cycles, ok);
    if (!ok) return;
    env.clk_cycles(2);
    unused_commands(env, ST_TIMING);
    wait_training(env, ST_EQ, 400 * block_cycles, ok);
    if (!ok) return;
    unused_commands(env, ST_EQ);
    wait_training(env, ST_EXCHANGE, 400 * block_cycles, ok);
    if (!ok) return;

    // EXCHANGE as the corner tests run it, with the commands first
    unused_commands(env, ST_EXCHANGE);
    check(env.line_vif.link_state == ST_EXCHANGE, "EXCHANGE left after START and PROCEED");
    env.read_dfe(dfe);
    env.partner.taps = dfe;
    env.command(CMD_THP_COMMIT);
    schedule_precoding(env, ok);
    if (!ok) return;
    wait_in(env, ST_DATA, (4096 + 32 * BLOCK_LEN) * block_cycles / BLOCK_LEN, ok);
    if (!ok) return;

    // the walk so far
    expected = '{ST_AGC, ST_ECHO, ST_NEXT, ST_SILENT, ST_TIMING, ST_EQ, ST_EXCHANGE, ST_DATA};
    walk = "";
    for (int i = first; i < env.change_state.size(); i++) begin
      named = seq_state_e'(env.change_state[i]);
      walk  = {walk, " ", named.name()};
    end
    note({"states after reset:", walk});
    check(env.change_state.size() - first == expected.size(), {"training walked", walk});
    foreach (expected[i]) begin
      if (first + i < env.change_state.size() && env.change_state[first+i] != expected[i])
        fail($sformatf("state %0d of the training is %0d, %s expected", i,
                       env.change_state[first+i], expected[i].name()));
    end
    length = state_length(env, ST_AGC);
    check(length == AGC_BLOCKS_FAST * block_cycles, $sformatf(
          "AGC lasted %0d cycles, LIMIT.AGC_BLOCKS is %0d blocks", length, AGC_BLOCKS_FAST));
    length = state_length(env, ST_ECHO);
    check(length == GEAR_BLOCKS_FAST * block_cycles, $sformatf(
          "ECHO lasted %0d cycles, its gear schedule %0d blocks", length, GEAR_BLOCKS_FAST));
    length = state_length(env, ST_NEXT);
    check(length == GEAR_BLOCKS_FAST * block_cycles, $sformatf(
          "NEXT lasted %0d cycles, its gear schedule %0d blocks", length, GEAR_BLOCKS_FAST));
    length = state_length(env, ST_SILENT);
    check(length >= 34 * block_cycles, $sformatf(
          "SILENT lasted only %0d cycles, the PROCEED came after 34 blocks", length));

    // DATA with a valid snapshot
    capture(env, slow, ok, epoch);
    if (!ok) return;
    irq_clear(env);
    foreach (entries[s]) entries[s] = env.entries[s];
    unused_commands(env, ST_DATA);
    env.symbols(16 * BLOCK_LEN);
    foreach (entries[s]) begin
      check(env.entries[s] == entries[s], $sformatf(
            "state %0d entered after START and PROCEED in DATA", s));
    end
    env.read(REG_STATUS, value);
    check(value[3:0] == ST_DATA && value[STATUS_SNAP_VALID], $sformatf(
          "STATUS 0x%08h after START and PROCEED in DATA, DATA with a valid snapshot expected",
          value));
    irq_expect(env, '0, irq_bit(IRQ_FALLBACK) | irq_bit(IRQ_TIMEOUT) | irq_bit(IRQ_DATA_UP) |
               irq_bit(IRQ_CAPTURE_DONE), "START and PROCEED in DATA");
    read_header(env, slow, ok, first);
    check(ok && first == epoch, "snapshot header changed after START and PROCEED in DATA");
    $display("RESULTS of spec_commands at %s: walk%s, SILENT %0d cycles", rate_name(slow), walk,
             state_length(env, ST_SILENT));
  endtask

  // CAPTURE RULES
  // A CAPTURE command in IDLE and in training is dropped. In DATA, further commands while one is
  // pending and while it runs are dropped, so one capture follows. A capture commanded while a
  // pair clips waits until the pair's hold has run out. A periodic capture repeats on its
  // period.
  task automatic capture_rules(abt_env env);
    localparam int PERIOD = 96;
    localparam int CLIP_BLOCKS = 24;
    bit            slow;
    bit            ok;
    bit            done;
    bit            valid;
    bit            trained;
    int            pair;
    int            hold;
    int            epoch;
    int            block_epoch;
    int            release_epoch;
    int            epochs   [$];
    longint        epoch_block;
    longint        command_block;
    longint        boundary;
    longint        released;
    logic   [31:0] value;
    watchdog_limit = 6_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;

    // commands outside DATA
    fast_settings(env, slow, 16'hFFFF);
    env.read(REG_FREEZE, value);
    hold = int'(value[7:0]) < min_hold(slow) ? min_hold(slow) : int'(value[7:0]);
    irq_clear(env);
    env.command(CMD_CAPTURE);
    clear_record_ids(env);

    // train() uses the bus only at its start, in SILENT and in EXCHANGE
    fork
      begin
        bit in_state;
        wait_in(env, ST_ECHO, 200 * block_cycles, in_state);
        env.clk_cycles(4 * block_cycles);
        if (in_state) env.command(CMD_CAPTURE);
        wait_in(env, ST_TIMING, 2000 * block_cycles, in_state);
        env.clk_cycles(4 * block_cycles);
        if (in_state) env.command(CMD_CAPTURE);
      end
      train(env, trained);
    join
    if (!trained) return;
    env.symbols(60 * BLOCK_LEN);
    irq_expect(env, '0, irq_bit(IRQ_CAPTURE_DONE), "60 blocks into DATA after commands outside DATA");
    expect_snap_valid(env, 1'b0, "after CAPTURE commands outside DATA");

    // one capture for three commands
    irq_clear(env);
    epoch_here(env, epoch_block, block_epoch);
    command_in_block(env, CMD_CAPTURE, command_block, ok);
    if (!ok) return;
    boundary = capture_boundary(command_block);
    env.clk_cycles(block_cycles);
    env.command(CMD_CAPTURE);
    while (env.cycles < boundary + 2 * block_cycles) @(negedge env.line_vif.clk);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_BUSY, 32'h1 << STATUS_SNAP_BUSY,
                    "STATUS.SNAP_BUSY two blocks after the capture boundary");
    env.command(CMD_CAPTURE);
    wait_done(env, 60, done);
    check(done, "no CAPTURE_DONE after three CAPTURE commands");
    read_header(env, slow, valid, epoch);
    check(valid && epoch == epoch_of(boundary, epoch_block, block_epoch), $sformatf(
          "capture at epoch %0d, the first command's boundary was epoch %0d", epoch,
          epoch_of(boundary, epoch_block, block_epoch)));
    irq_clear(env);
    env.symbols(60 * BLOCK_LEN);
    irq_expect(env, '0, irq_bit(IRQ_CAPTURE_DONE), "60 blocks after the capture of three commands");

    // a command while a pair clips
    pair = rand_range(NUM_PAIRS - 1);
    env.frontend.override_value[pair] = 2047;
    env.frontend.override_on[pair] = 1'b1;
    env.symbols(2 * BLOCK_LEN);
    irq_clear(env);
    env.command(CMD_CAPTURE);
    env.symbols(CLIP_BLOCKS * BLOCK_LEN);
    env.status(value);
    check(!value[STATUS_SNAP_BUSY] && value[STATUS_FREEZE_LSB+pair], $sformatf(
          "STATUS 0x%08h with pair %0d clipping, frozen and no capture running expected", value,
          pair));
    env.frontend.override_on[pair] = 1'b0;
    released = env.cycles;
    env.read(REG_EPOCH, value);
    release_epoch = int'(value[15:0]);
    wait_done(env, hold + 60, done);
    check(done, "no CAPTURE_DONE after the clipping ended");
    read_header(env, slow, valid, epoch);
    $display("RESULTS of spec_capture_rules at %s: clip of pair %0d ended near epoch %0d, capture at epoch %0d, hold %0d blocks",
             rate_name(slow), pair, release_epoch, epoch, hold);
    check(valid && int'(16'(epoch - release_epoch)) >= hold - 1
          && int'(16'(epoch - release_epoch)) <= hold + 3, $sformatf(
          "capture at epoch %0d, the clip ended near epoch %0d and the hold is %0d blocks", epoch,
          release_epoch, hold));

    // periodic captures
    irq_clear(env);
    env.write(REG_CAPTURE, 32'h0001_0000 | PERIOD);
    for (int i = 0; i < 3; i++) begin
      wait_done(env, PERIOD + 40, done);
      if (!done) begin
        fail($sformatf("periodic capture %0d did not come within %0d blocks", i, PERIOD + 40));
        return;
      end
      read_header(env, slow, valid, epoch);
      check(valid, "periodic capture left no valid header");
      epochs.push_back(epoch);
      irq_clear(env);
    end
    $display("RESULTS of spec_capture_rules: periodic captures at epochs %0d %0d %0d, period %0d",
             epochs[0], epochs[1], epochs[2], PERIOD);
    for (int i = 1; i < 3; i++) begin
      check(int'(16'(epochs[i] - epochs[i-1])) == PERIOD, $sformatf(
            "periodic captures at epochs %0d and %0d, CAPTURE.PERIOD %0d", epochs[i-1], epochs[i],
            PERIOD));
    end
    env.write(REG_CAPTURE, PERIOD);
    irq_clear(env);
    env.symbols((PERIOD + 40) * BLOCK_LEN);
    irq_expect(env, '0, irq_bit(IRQ_CAPTURE_DONE), "a period after CAPTURE.AUTO was cleared");
  endtask

  // FREEZE RULES
  // A clip in IDLE freezes no pair. In ECHO a clip freezes its pair, and one that lasts past
  // FREEZE.LIMIT raises no retrain and no fallback. In DATA a FREEZE.LIMIT below the hold time
  // makes a single clip raise the retrain, which restores. A clip hold runs on over a stop.
  task automatic clip_samples(abt_env env, int pair, int samples);
    env.frontend.override_value[pair] = rand_range(1) ? 2047 : -2048;
    env.frontend.override_on[pair] = 1'b1;
    env.symbols(samples);
    env.frontend.override_on[pair] = 1'b0;
  endtask

  task automatic freeze_rules(abt_env env);
    localparam int LIMIT_SHORT = 2;
    bit            slow;
    bit            ok;
    int            epoch;
    int            pair;
    int            hold;
    int            frozen_reads;
    int            idle_reads;
    int unsigned   entries [16];
    int unsigned   restores;
    int unsigned   datas;
    longint        clipped_at;
    longint        left;
    longint        last_frozen;
    logic   [31:0] value;
    logic   [31:0] freeze;
    poll_t         polls   [$];
    watchdog_limit = 4_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    env.read(REG_FREEZE, freeze);
    hold = int'(freeze[7:0]) < min_hold(slow) ? min_hold(slow) : int'(freeze[7:0]);

    // IDLE
    pair = rand_range(NUM_PAIRS - 1);
    irq_clear(env);
    clip_samples(env, pair, 2 * BLOCK_LEN);
    repeat (8) begin
      env.status(value);
      check(value[23:20] == '0, $sformatf("STATUS.FREEZE 0x%h after a clip in IDLE", value[23:20]));
      env.symbols(BLOCK_LEN / 2);
    end
    irq_expect(env, irq_bit(IRQ_CLIP), '0, "clip in IDLE");

    // ECHO, with the clip longer than the freeze limit
    env.write(REG_FREEZE, {16'(LIMIT_SHORT), 8'h00, freeze[7:0]});
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_ECHO, 40 * block_cycles, ok);
    if (!ok) return;
    irq_clear(env);
    foreach (entries[s]) entries[s] = env.entries[s];
    env.frontend.override_value[pair] = 2047;
    env.frontend.override_on[pair] = 1'b1;
    frozen_reads = 0;
    repeat (16) begin
      env.symbols(BLOCK_LEN);
      env.status(value);
      if (value[STATUS_FREEZE_LSB+pair]) frozen_reads++;
    end
    env.frontend.override_on[pair] = 1'b0;
    env.symbols((hold + 2) * BLOCK_LEN);
    check(frozen_reads >= 15, $sformatf("pair %0d frozen in only %0d of 16 reads while clipping in ECHO",
                                        pair, frozen_reads));
    irq_expect(env, irq_bit(IRQ_CLIP), irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK) | irq_bit(
               IRQ_TIMEOUT), "clip past the freeze limit in ECHO");
    check(env.entries[ST_RESTORE] == entries[ST_RESTORE] && env.entries[ST_LISTEN] ==
          entries[ST_LISTEN] && env.entries[ST_IDLE] == entries[ST_IDLE] && env.entries[ST_AGC] ==
          entries[ST_AGC], "a clip in training left the training");
    check(env.line_vif.link_state inside {ST_ECHO, ST_NEXT}, $sformatf(
          "state %0d after the clip in ECHO", env.line_vif.link_state));
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;

    // DATA, a single clip with the limit below the hold
    env.write(REG_FREEZE, freeze);
    train(env, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.write(REG_FREEZE, {16'(LIMIT_SHORT), 8'h00, freeze[7:0]});
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    clipped_at = env.cycles;
    clip_samples(env, pair, 1);
    wait_entry(env, ST_RESTORE, restores, (LIMIT_SHORT + 4) * block_cycles, ok);
    if (!ok) return;
    left = env.state_since - clipped_at;
    if (ok) wait_entry(env, ST_DATA, datas, 8 * 1536, ok);
    if (!ok) return;
    $display("RESULTS of spec_freeze_rules at %s: a single clip with FREEZE.LIMIT %0d and hold %0d left DATA after %0d cycles",
             rate_name(slow), LIMIT_SHORT, hold, left);
    check(left <= (LIMIT_SHORT + 3) * block_cycles, $sformatf(
          "RESTORE %0d cycles after the clip, FREEZE.LIMIT %0d blocks", left, LIMIT_SHORT));
    irq_expect(env, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_RESTORE_DONE), irq_bit(
               IRQ_FALLBACK) | irq_bit(IRQ_RESTORE_REFUSED), "single clip under a short limit");

    // a clip hold over a stop
    env.write(REG_FREEZE, freeze);
    env.symbols(8 * BLOCK_LEN);
    env.status(value);
    check(value[23:20] == '0, $sformatf("STATUS.FREEZE 0x%h in DATA before the last clip",
                                        value[23:20]));
    clipped_at = env.cycles;
    clip_samples(env, pair, 1);
    env.command(CMD_STOP);
    idle_reads = 0;
    frozen_reads = 0;
    last_frozen = -1;
    while (env.cycles < clipped_at + (hold + 4) * block_cycles) poll_status(env, polls);
    foreach (polls[i]) begin
      if (polls[i].status[3:0] != ST_IDLE) continue;
      idle_reads++;
      if (polls[i].status[STATUS_FREEZE_LSB+pair]) begin
        frozen_reads++;
        last_frozen = polls[i].start;
      end
      if ((polls[i].status[23:20] & ~(4'h1 << pair)) != '0)
        fail($sformatf("STATUS.FREEZE 0x%h in IDLE with only pair %0d clipped",
                       polls[i].status[23:20], pair));
    end
    $display("RESULTS of spec_freeze_rules: clip then stop, pair %0d frozen in %0d of %0d reads in IDLE, last %0d cycles after the clip",
             pair, frozen_reads, idle_reads, last_frozen - clipped_at);
    check(last_frozen >= clipped_at + (hold - 1) * block_cycles - 48, $sformatf(
          "pair %0d last read frozen %0d cycles after its clip, hold %0d blocks", pair,
          last_frozen - clipped_at, hold));
    check(!polls[polls.size()-1].status[STATUS_FREEZE_LSB+pair], $sformatf(
          "pair %0d still frozen %0d blocks after its clip", pair, hold + 4));
  endtask

  // FREEZE LIMIT BEFORE THE POST-RESTORE CHECK PASSES
  // A link trained with the register defaults captures, and then one pair loses the partner's
  // signal, so its MSE lies far over the long-term MSE stored for it and the post-restore check
  // of the next restore cannot pass. A retrain request restores the link, and from the entry to
  // DATA the same pair also clips, with FREEZE.LIMIT shortened to a point well inside
  // RESTORE.WINDOW. The link must fall back and not restore.
  task automatic check_freeze_limit(abt_env env);
    localparam int LIMIT_BLOCKS = 12;
    bit            slow;
    bit            ok;
    int            epoch;
    int            pair;
    int            stored;
    int            highest;
    int            lowest;
    int unsigned   restores;
    int unsigned   datas;
    longint        clip_from;
    longint        left;
    logic   [31:0] window;
    logic   [31:0] margins;
    logic   [31:0] value;
    logic   [31:0] freeze;
    logic   [31:0] words  [2];
    abt_top_corner_tests_pkg::defaults = 1;
    abt_top_corner_tests_pkg::full_training = 1;
    slow = rate_arg();
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    pair = rand_range(NUM_PAIRS - 1);
    for (int w = 0; w < 2; w++) env.read(snap_addr(4 * (PAIR_RECORD + pair) + 3, w), words[w]);
    stored = int'({words[1][11:0], words[0][31:28]});
    env.read(REG_RESTORE, window);
    env.read(REG_MSE_MARGIN, margins);
    env.read(REG_FREEZE, freeze);

    // the pair loses the partner's signal, then the restore
    env.frontend.through_off[pair] = 1'b1;
    env.symbols(8 * BLOCK_LEN);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    void'(retrain_soon(env));
    wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 8 * 1536, ok);
    if (!ok) return;

    // the clip and the short limit from the first cycles of DATA, the pair's MSE read on the way
    env.frontend.override_value[pair] = -2048;
    env.frontend.override_on[pair] = 1'b1;
    clip_from = env.cycles;
    env.write(REG_FREEZE, {16'(LIMIT_BLOCKS), freeze[15:0]});
    highest = 0;
    lowest = 32'hFFFF;
    while (env.cycles < clip_from + (LIMIT_BLOCKS + 16) * block_cycles
           && env.line_vif.link_state == ST_DATA) begin
      env.read(REG_PAIR + 16'(16 * pair), value);
      if (env.line_vif.link_state != ST_DATA) break;
      if (int'(value[15:0]) > highest) highest = int'(value[15:0]);
      if (int'(value[15:0]) < lowest) lowest = int'(value[15:0]);
    end
    while (env.cycles < clip_from + (LIMIT_BLOCKS + 16) * block_cycles
           && env.line_vif.link_state == ST_DATA) begin
      @(negedge env.line_vif.clk);
    end
    env.frontend.override_on[pair] = 1'b0;
    env.frontend.through_off[pair] = 1'b0;
    env.write(REG_FREEZE, freeze);
    left = env.state_since - clip_from;
    env.symbols(4 * BLOCK_LEN);
    env.read(REG_IRQ_STATUS, value);
    $display("RESULTS of spec_check_freeze_limit at %s: pair %0d, stored MSE 0x%04h, PAIR_MSE 0x%04h to 0x%04h in DATA, state %0d %0d cycles into the clip, IRQ_STATUS 0x%03h, RESTORE.WINDOW %0d blocks, FREEZE.LIMIT %0d",
             rate_name(slow), pair, stored, lowest, highest, env.line_vif.link_state, left,
             value[NUM_IRQ-1:0], window[15:0], LIMIT_BLOCKS);

    // the case needs a check that cannot pass
    check(lowest > stored + int'(margins[31:16]), $sformatf(
          "PAIR_MSE of pair %0d fell to 0x%04h, within the restore margin of its stored 0x%04h",
          pair, lowest, stored));
    check(env.line_vif.link_state == ST_LISTEN, $sformatf(
          "state %0d after a freeze limit before the post-restore check passed, LISTEN expected",
          env.line_vif.link_state));
    check(left <= (LIMIT_BLOCKS + 4) * block_cycles, $sformatf(
          "DATA left %0d cycles into the clip, FREEZE.LIMIT %0d blocks", left, LIMIT_BLOCKS));
    check(env.entries[ST_RESTORE] == restores + 1, "the freeze limit before the check restored again");
    check(value[IRQ_FALLBACK] && value[IRQ_FREEZE_LIMIT] && !value[IRQ_RESTORE_REFUSED], $sformatf(
          "IRQ_STATUS 0x%03h, FALLBACK and FREEZE_LIMIT expected without RESTORE_REFUSED",
          value[NUM_IRQ-1:0]));
  endtask

  // STOP RULES
  // A stop in ECHO with a committed THP set waiting for its swap withdraws the set, and shadow
  // writes are taken again. A stop while a capture runs aborts it and leaves no valid snapshot,
  // and the capture never completes.
  task automatic stop_rules(abt_env env);
    bit            slow;
    bit            ok;
    bit            done;
    int            epoch;
    int            block_epoch;
    int            taps     [NUM_PAIRS][THP_TAPS];
    longint        epoch_block;
    longint        command_block;
    longint        boundary;
    logic   [31:0] value;
    watchdog_limit = 3_000_000;
    slow = rate_arg();

    // armed set at a stop
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_ECHO, 40 * block_cycles, ok);
    if (!ok) return;
    foreach (taps[p, k]) taps[p][k] = rand_range(4000) - 2000;
    env.write_shadow(taps);
    irq_clear(env);
    env.command(CMD_THP_COMMIT);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_THP_ARMED, 32'h1 << STATUS_THP_ARMED,
                    "STATUS.THP_ARMED after a commit in ECHO");
    env.expect_error(1'b1, shadow_addr(1, 5), 32'h0000_0123);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_THP_ARMED, 32'h1 << STATUS_THP_ARMED,
                    "STATUS.THP_ARMED before the stop");
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_THP_ARMED, "STATUS.THP_ARMED after the stop");
    env.write(shadow_addr(1, 5), 32'h0000_0123);
    env.read_expect(shadow_addr(1, 5), 32'h0000_0123, '1, "shadow word written after the stop");
    env.symbols(8 * BLOCK_LEN);
    irq_expect(env, '0, irq_bit(IRQ_THP_SWAP), "stop with an armed set");

    // capture at a stop
    train(env, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    irq_clear(env);
    epoch_here(env, epoch_block, block_epoch);
    command_in_block(env, CMD_CAPTURE, command_block, ok);
    if (!ok) return;
    boundary = capture_boundary(command_block);
    while (env.cycles < boundary + 3 * block_cycles) @(negedge env.line_vif.clk);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_BUSY, 32'h1 << STATUS_SNAP_BUSY,
                    "STATUS.SNAP_BUSY three blocks after the capture boundary");
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    wait_done(env, 60, done);
    env.status(value);
    $display("RESULTS of spec_stop_rules at %s: stop during a capture, STATUS 0x%08h 60 blocks later, CAPTURE_DONE %0d",
             rate_name(slow), value, done);
    check(!done, "the capture stopped by the stop command completed");
    check(!value[STATUS_SNAP_VALID] && !value[STATUS_SNAP_BUSY], $sformatf(
          "STATUS 0x%08h after a stop during a capture, no valid snapshot and no busy store expected",
          value));
    irq_expect(env, '0, irq_bit(IRQ_FALLBACK) | irq_bit(IRQ_RESTORE_DONE), "stop during a capture");
  endtask

  // MODE WRITES DURING TRAINING
  // MODE with the other rate and another partition count is written in AGC. The training goes
  // on in the old mode to SILENT, and a stop keeps it. The next start takes the new mode.
  // In its AGC the role and the first rate are written, and a short LIMIT.BLOCKS then times
  // AGC out: TIMEOUT and FALLBACK, and LISTEN in the mode written.
  task automatic training_modes(abt_env env);
    bit            slow;
    bit            ok;
    int unsigned   switches;
    int unsigned   agcs;
    logic   [31:0] first_mode;
    logic   [31:0] second_mode;
    logic   [31:0] third_mode;
    logic   [31:0] limit;
    logic   [31:0] value;
    longint        agc_entry;
    longint        limit_cycle;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    env.read(REG_MODE, first_mode);
    env.read(REG_LIMIT, limit);
    second_mode = first_mode;
    second_mode[0] = !first_mode[0];
    second_mode[11:8] = 4'd3;
    third_mode = first_mode;
    third_mode[1] = 1'b1;

    // the write in AGC, then the old mode up to SILENT
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_AGC, 4 * block_cycles, ok);
    if (!ok) return;
    env.symbols(2 * BLOCK_LEN);
    switches = env.rate_switches;
    env.write(REG_MODE, second_mode);
    limit_cycle = env.cycles + 100 * block_cycles;
    while (env.line_vif.link_state != ST_SILENT && env.cycles < limit_cycle) begin
      env.symbols(4 * BLOCK_LEN);
      env.status(value);
      check((value & STATUS_MODES) == (32'(first_mode[0]) << 4 | 32'(first_mode[11:8]) << 8),
            $sformatf("STATUS 0x%08h in state %0d after MODE 0x%08h was written in AGC", value,
                      value[3:0], second_mode));
    end
    check(env.line_vif.link_state == ST_SILENT, "SILENT not reached");
    check(env.rate_switches == switches, "symbol rate changed during the training");
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    env.symbols(4 * BLOCK_LEN);
    env.read_expect(REG_STATUS, 32'(first_mode[0]) << 4 | 32'(first_mode[11:8]) << 8,
                    STATUS_MODES, "STATUS in IDLE after the stop");

    // the next start in the new mode, with a block limit that AGC reaches first
    env.write(REG_LIMIT, {limit[31:16], 16'd4});
    agcs = env.entries[ST_AGC];
    env.command(CMD_START);
    wait_entry(env, ST_AGC, agcs, 4 * block_cycles, ok);
    if (!ok) return;
    agc_entry = env.state_since;
    block_cycles = second_mode[0] ? 2 * BLOCK_LEN : BLOCK_LEN;
    irq_clear(env);
    env.write(REG_MODE, third_mode);
    env.read_expect(REG_STATUS, 32'(second_mode[0]) << 4 | 32'(second_mode[11:8]) << 8 | ST_AGC,
                    STATUS_MODES | 32'hF, "STATUS in AGC after the start");
    env.symbols(BLOCK_LEN);
    check(env.tx_slow == second_mode[0], "pcs_tx_strobe_o does not run at the new rate");
    check(env.rate_switches == switches + 1, $sformatf(
          "%0d symbol rate switches by the start, one expected", env.rate_switches - switches));
    check(env.rate_switch_cycle >= agc_entry && env.rate_switch_cycle <= agc_entry + 3, $sformatf(
          "rate switched in cycle %0d, AGC entered in cycle %0d", env.rate_switch_cycle,
          agc_entry));

    // timeout of AGC, with the role and the first rate written in it
    wait_fallback(env, 12 * block_cycles, ok);
    if (!ok) return;
    $display("RESULTS of spec_training_modes at %s: AGC of the second training lasted %0d cycles, then state %0d",
             rate_name(slow), env.state_since - agc_entry, env.line_vif.link_state);
    check_fallback_state(env);
    check(env.state_since - agc_entry == 4 * block_cycles, $sformatf(
          "AGC timed out after %0d cycles, LIMIT.BLOCKS 4 of %0d", env.state_since - agc_entry,
          block_cycles));
    irq_expect(env, irq_bit(IRQ_TIMEOUT) | irq_bit(IRQ_FALLBACK), irq_bit(IRQ_RESTORE_REFUSED) |
               irq_bit(IRQ_DATA_UP), "AGC timeout");
    block_cycles = third_mode[0] ? 2 * BLOCK_LEN : BLOCK_LEN;
    env.symbols(4 * BLOCK_LEN);
    env.read_expect(REG_STATUS, 32'(third_mode[0]) << 4 | 32'(third_mode[1]) << 5 |
                    32'(third_mode[11:8]) << 8 | ST_LISTEN, STATUS_MODES | 32'hF,
                    "STATUS in LISTEN after the timeout");
    check(env.tx_slow == third_mode[0], "pcs_tx_strobe_o does not run at the rate of the fallback");
    check(env.rate_switches == switches + 2, $sformatf(
          "%0d symbol rate switches, two expected", env.rate_switches - switches));
    env.write(REG_LIMIT, limit);
  endtask

  // INTERRUPT RULES
  // With DATA_UP alone enabled, irq_o stays low through the training while CLIP and THP_SWAP
  // are latched, and rises as DATA is entered. A capture then latches CAPTURE_DONE with irq_o low, and
  // enabling it raises irq_o. Clearing each bit lowers irq_o again.
  task automatic irq_rules(abt_env env);
    bit            slow;
    bit            ok;
    bit            trained;
    int            rises;
    int            epoch;
    longint        data_at;
    longint        irq_at;
    logic   [31:0] value;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_DATA_UP));
    irq_clear(env);
    clear_record_ids(env);

    // a clip in ECHO latches CLIP, which is not enabled
    rises = env.irq_monitor.rises;
    data_at = -1;
    irq_at = -1;
    fork
      begin
        bit in_state;
        wait_in(env, ST_ECHO, 200 * block_cycles, in_state);
        env.frontend.override_value[1] = 2047;
        env.frontend.override_on[1] = 1'b1;
        env.clk_cycles(4);
        env.frontend.override_on[1] = 1'b0;
        while (env.line_vif.link_state != ST_DATA && env.cycles < 4_000_000)
          @(negedge env.line_vif.clk);
        data_at = env.state_since;
        wait_level(env, 1'b1, 16, irq_at);
      end
      train(env, trained);
    join
    if (!trained) return;
    env.read(REG_IRQ_STATUS, value);
    $display("RESULTS of spec_irq_rules at %s: DATA entered in cycle %0d, irq_o high in cycle %0d, IRQ_STATUS 0x%03h",
             rate_name(slow), data_at, irq_at, value[NUM_IRQ-1:0]);
    check(value[IRQ_DATA_UP] && value[IRQ_CLIP] && value[IRQ_THP_SWAP], $sformatf(
          "IRQ_STATUS 0x%03h in DATA, DATA_UP, CLIP and THP_SWAP expected", value[NUM_IRQ-1:0]));
    check(irq_at >= data_at && irq_at <= data_at + 4, $sformatf(
          "irq_o rose %0d cycles after link_state_o showed DATA", irq_at - data_at));
    check(env.irq_monitor.rises == rises + 1, $sformatf(
          "irq_o rose %0d times up to DATA with only DATA_UP enabled", env.irq_monitor.rises - rises));
    env.write(REG_IRQ_STATUS, irq_bit(IRQ_DATA_UP));
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high after DATA_UP was cleared");

    // CAPTURE_DONE latched while disabled, then enabled
    rises = env.irq_monitor.rises;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    check(env.irq_monitor.rises == rises, "irq_o rose on CAPTURE_DONE, which is not enabled");
    env.read_expect(REG_IRQ_RAW, '0, irq_bit(IRQ_CAPTURE_DONE), "IRQ_RAW.CAPTURE_DONE after the capture");
    env.write(REG_IRQ_STATUS, irq_bit(IRQ_CAPTURE_DONE));
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_CAPTURE_DONE));
    wait_level(env, 1'b1, 8, irq_at);
    check(irq_at >= 0, "irq_o low with CAPTURE_DONE latched and enabled");
    env.write(REG_IRQ_STATUS, irq_bit(IRQ_CAPTURE_DONE));
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high after CAPTURE_DONE was cleared");
    env.read_expect(REG_IRQ_STATUS, irq_bit(IRQ_CLIP), irq_bit(IRQ_CLIP) | irq_bit(IRQ_CAPTURE_DONE)
                    | irq_bit(IRQ_DATA_UP), "IRQ_STATUS with CLIP left latched");
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_CLIP));
    wait_level(env, 1'b1, 8, irq_at);
    check(irq_at >= 0, "irq_o low with CLIP latched and enabled");
    env.write(REG_IRQ_STATUS, IRQ_ALL);
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high with every event cleared");
  endtask

  // ANNOUNCEMENTS OF THE PARTNER'S PRECODING
  // pcs_rx_precode_i comes on a strobe in TIMING, then as the interface asks in EXCHANGE, and
  // again 200 strobes later in EXCHANGE. Only the second counts: every pair's slicer gives PAM2
  // codes up to the strobe that the announcement names and PAM16 codes from it on, and DATA
  // comes before a count from the third announcement could allow.
  localparam int LATE_ANNOUNCE = 200;  // strobes from the one taken to the repeat
  localparam int SWITCH_SPAN = 184;  // strobes checked on each side of the slicer switch

  task automatic announce_rules(abt_env env);
    bit            slow;
    bit            ok;
    bit            trained;
    int            pam2;
    int            code;
    longint        timing_stray;
    longint        announced;
    longint        repeated;
    longint        data_strobe;
    longint        switch_strobe;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    start_link(env, slow, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    clear_record_ids(env);
    timing_stray = -1;
    announced = -1;
    repeated = -1;
    data_strobe = -1;

    // the strays are placed beside the training, which alone uses the bus
    fork
      begin
        bit in_state;
        wait_in(env, ST_TIMING, 4000 * block_cycles, in_state);
        if (in_state) begin
          env.clk_cycles(4 * block_cycles);
          timing_stray = env.sink.count + 8;
          env.sink.stray_at = timing_stray;
        end
        while (env.sink.announce_at < 0 && env.cycles < 4_000_000) @(negedge env.line_vif.clk);
        announced = env.sink.announce_at;
        repeated = announced + LATE_ANNOUNCE;
        env.sink.stray_at = repeated;
        while (env.line_vif.link_state != ST_DATA && env.cycles < 4_000_000)
          @(negedge env.line_vif.clk);
        data_strobe = env.sink.count;
      end
      train(env, trained);
    join
    if (!trained) return;
    switch_strobe = announced + PRECODE_LEAD;
    $display("RESULTS of spec_announce at %s: announcements on RX strobes %0d (TIMING), %0d and %0d (EXCHANGE), DATA at strobe %0d",
             rate_name(slow), timing_stray, announced, repeated, data_strobe);
    check(timing_stray >= 0, "no announcement was placed in TIMING");
    check(data_strobe >= switch_strobe, $sformatf(
          "DATA at RX strobe %0d, before the %0d strobes from the announcement taken",
          data_strobe, PRECODE_LEAD));
    check(data_strobe < repeated + PRECODE_LEAD, $sformatf(
          "DATA at RX strobe %0d, the repeated announcement seems to have been taken", data_strobe));
    check(data_strobe > repeated, "the repeat came after DATA, so it was not in EXCHANGE");

    // the slicer switch of every pair
    while (env.sink.count < switch_strobe + SWITCH_SPAN && env.cycles < 4_000_000)
      @(negedge env.line_vif.clk);
    if (switch_strobe + SWITCH_SPAN > env.sink.count || switch_strobe - SWITCH_SPAN
        < env.sink.count - SYMBOL_LOG) begin
      fail("the strobes around the slicer switch are not in the sink's log");
      return;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      pam2 = 0;
      for (longint i = switch_strobe - SWITCH_SPAN; i < switch_strobe - 8; i++) begin
        code = int'(env.sink.code_log[p][i%SYMBOL_LOG]);
        if (code == 3 || code == 12) pam2++;
      end
      check(pam2 == SWITCH_SPAN - 8, $sformatf(
            "pair %0d: %0d of %0d codes before the slicer switch are PAM2 decisions", p, pam2,
            SWITCH_SPAN - 8));
      pam2 = 0;
      for (longint i = switch_strobe + 8; i < switch_strobe + SWITCH_SPAN; i++) begin
        code = int'(env.sink.code_log[p][i%SYMBOL_LOG]);
        if (code == 3 || code == 12) pam2++;
      end
      check(pam2 < (SWITCH_SPAN - 8) / 2, $sformatf(
            "pair %0d: %0d of %0d codes after the slicer switch are 3 or 12, PAM16 decisions expected",
            p, pam2, SWITCH_SPAN - 8));
    end
  endtask

  // REQUEST IN THE TAIL OF A CAPTURE
  // A capture is timed from its boundary to CAPTURE_DONE on irq_o: the loops are frozen for
  // ceil(n / 2) blocks with n active partitions, and the capture ends about three blocks later
  // at 5G (31 blocks for 28) and about one block later at 2.5G (about 15 for 14).
  // A second capture takes a retrain request between those two points. The capture must finish,
  // DATA follow it without verify or load, and the set of that capture be the valid one.
  task automatic capture_tail(abt_env env);
    bit            slow;
    bit            ok;
    bit            valid;
    int            epoch;
    int            block_epoch;
    int            partitions;
    int            frozen_blocks;
    int            tail_blocks;
    int unsigned   restores;
    int unsigned   datas;
    longint        epoch_block;
    longint        command_block;
    longint        boundary;
    longint        done_at;
    longint        length;
    longint        request;
    longint        data_at;
    longint        valid_at;
    longint        limit;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    partitions = slow ? NUM_PAIRS * ((echo_parts + 1) / 2 + 3) : NUM_PAIRS * (echo_parts + 6);
    frozen_blocks = (partitions + 1) / 2;
    tail_blocks = slow ? 1 : 3;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_CAPTURE_DONE));

    // a capture alone
    irq_clear(env);
    epoch_here(env, epoch_block, block_epoch);
    command_in_block(env, CMD_CAPTURE, command_block, ok);
    if (!ok) return;
    boundary = capture_boundary(command_block);
    wait_level(env, 1'b1, 80 * block_cycles, done_at);
    if (done_at < 0) begin
      fail("no CAPTURE_DONE on irq_o within 80 blocks");
      return;
    end
    length = done_at - boundary;
    $display("RESULTS of spec_capture_tail at %s, %0d active partitions: CAPTURE_DONE on irq_o %0d cycles (%0.2f blocks) after the boundary, loops frozen for %0d blocks",
             rate_name(slow), partitions, length, real'(length) / real'(block_cycles),
             frozen_blocks);
    check(length > (frozen_blocks + tail_blocks - 1) * block_cycles
          && length <= (frozen_blocks + tail_blocks + 1) * block_cycles, $sformatf(
          "capture ended %0d cycles after its boundary, %0d blocks of freeze and about %0d more expected",
          length, frozen_blocks, tail_blocks));

    // a request in the tail of the next one
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    epoch_here(env, epoch_block, block_epoch);
    command_in_block(env, CMD_CAPTURE, command_block, ok);
    if (!ok) return;
    boundary = capture_boundary(command_block);
    request = boundary + (longint'(frozen_blocks) * block_cycles + length) / 2;
    env.retrain_cycle = request - RETRAIN_PIN_DELAY;
    done_at = -1;
    data_at = -1;
    limit = boundary + 120 * block_cycles;
    while (env.cycles < limit && data_at < 0) begin
      @(negedge env.line_vif.clk);
      if (done_at < 0 && env.line_vif.irq === 1'b1) done_at = env.cycles;
      if (env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] > datas) data_at = env.cycles;
    end
    wait_valid(env, 8 * block_cycles, valid_at);
    $display("RESULTS of spec_capture_tail: request %0d cycles after the boundary, CAPTURE_DONE %0d, DATA %0d, pcs_rx_valid_o %0d cycles after the request",
             request - boundary, done_at - boundary, data_at - request, valid_at - request);
    check(request > boundary + frozen_blocks * block_cycles, "the request came before the tail");
    check(env.entries[ST_RESTORE] == restores + 1, "no single RESTORE for the request in the tail");
    check(data_at >= 0 && done_at >= 0 && done_at <= data_at, $sformatf(
          "DATA entered in cycle %0d, CAPTURE_DONE in cycle %0d", data_at, done_at));
    check(valid_at >= 0 && valid_at - request <= (slow ? 1600 : 1536), $sformatf(
          "pcs_rx_valid_o %0d cycles after the request", valid_at - request));
    irq_expect(env, irq_bit(IRQ_CAPTURE_DONE) | irq_bit(IRQ_RESTORE_DONE), irq_bit(
               IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), "request in the tail of a capture");
    read_header(env, slow, valid, epoch);
    check(valid && epoch == epoch_of(boundary, epoch_block, block_epoch), $sformatf(
          "snapshot epoch %0d after the request, the capture's boundary was epoch %0d", epoch,
          epoch_of(boundary, epoch_block, block_epoch)));
    expect_snap_valid(env, 1'b1, "after a request in the tail of a capture");
    env.symbols(24 * BLOCK_LEN);
    check(env.line_vif.link_state == ST_DATA, "link left DATA after the request in the tail");
  endtask

  // PROCEED OF A SLAVE IN LISTEN
  // A slave with the register defaults but MODE listens to the partner's training at +ppm. START
  // in LISTEN is ignored, and a PROCEED given at once, long before the timing loop can lock, is
  // kept: the slave stays in LISTEN until FREQ_LOCK rises on irq_o and then enters AGC at the
  // next block end without another command.
  task automatic slave_proceed(abt_env env);
    localparam int LISTEN_SYMBOLS = 400_000;
    bit            slow;
    bit            ok;
    int unsigned   listens;
    int unsigned   agcs;
    longint        listen_at;
    longint        proceed_at;
    longint        lock_at;
    longint        agc_at;
    longint        limit;
    logic   [31:0] value;
    real           ppm;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    ppm = arg_real("ppm", 0.0);
    block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    if (!env.use_channel(arg_string("channel", "ref100m"), rate_name(slow))) return;
    env.frontend.partner_period = 1.0 / (1.0 + ppm * 1.0e-6);
    env.frontend.partner_phase = real'(rand_range(999)) / 1000.0;
    fork
      watch_valid(env);
    join_none
    env.start();
    env.reset_both();
    env.write(REG_MODE, mode_word() | 32'h2 | 32'(slow));
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_FREQ_LOCK));
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_LISTEN, 4 * block_cycles, ok);
    if (!ok) return;
    listen_at = env.state_since;
    env.partner.mode = PARTNER_TRAIN;
    listens = env.entries[ST_LISTEN];
    agcs = env.entries[ST_AGC];
    env.command(CMD_START);
    env.command(CMD_PROCEED);
    proceed_at = env.cycles;
    env.status(value);
    check(value[3:0] == ST_LISTEN && !value[STATUS_FREQ_LOCK], $sformatf(
          "STATUS 0x%08h after PROCEED at the start of LISTEN, LISTEN without lock expected",
          value));

    // LISTEN until the lock, AGC at the block end after it
    lock_at = -1;
    agc_at = -1;
    limit = env.cycles + longint'(LISTEN_SYMBOLS) * block_cycles / BLOCK_LEN;
    while (env.cycles < limit && agc_at < 0) begin
      @(negedge env.line_vif.clk);
      if (lock_at < 0 && env.line_vif.irq === 1'b1) lock_at = env.cycles;
      if (env.line_vif.link_state != ST_LISTEN) agc_at = env.cycles;
    end
    $display("RESULTS of spec_slave_proceed at %s, %0.1f ppm: PROCEED %0d cycles into LISTEN, FREQ_LOCK on irq_o after %0d cycles, state %0d after %0d cycles",
             rate_name(slow), ppm, proceed_at - listen_at, lock_at - listen_at,
             env.line_vif.link_state, agc_at - listen_at);
    if (agc_at < 0) begin
      fail($sformatf("slave still in LISTEN after %0d symbols", LISTEN_SYMBOLS));
      return;
    end
    check(env.line_vif.link_state == ST_AGC, $sformatf("LISTEN left for state %0d",
                                                       env.line_vif.link_state));
    check(lock_at >= 0 && lock_at <= agc_at, "LISTEN left before FREQ_LOCK was raised");
    check(agc_at - lock_at <= block_cycles + 4, $sformatf(
          "AGC entered %0d cycles after FREQ_LOCK, the block end after the lock expected",
          agc_at - lock_at));
    check(env.entries[ST_LISTEN] == listens && env.entries[ST_AGC] == agcs + 1,
          "START in LISTEN restarted the training");
    env.read(REG_IRQ_STATUS, value);
    check(value[IRQ_FREQ_LOCK], "IRQ_STATUS.FREQ_LOCK not latched");
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
  endtask

  // SNAPSHOT WINDOW RULES
  // A window write with a partial strobe is refused and leaves the row as it was. At 2.5G a
  // mark written back between a START command and the block end that starts the training
  // completes without an error, but the training's restart undoes it. Written once STATUS shows
  // AGC, the mark validates the set again.
  task automatic window_rules(abt_env env);
    bit            slow;
    bit            ok;
    int            epoch;
    int unsigned   agcs;
    longint        grid;
    longint        block_start;
    longint        written;
    logic   [31:0] value;
    logic   [31:0] mark_word;
    logic   [31:0] spare;
    apb_resp_e     resp;
    watchdog_limit = 3_000_000;
    slow = rate_arg();
    link_up(env, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;

    // partial strobes
    spare = rand32();
    env.write(snap_addr(SPARE_ROW, 3), spare);
    env.expect_error(1'b1, snap_addr(SPARE_ROW, 3), ~spare, 4'b0111);
    env.expect_error(1'b1, snap_addr(SPARE_ROW, 3), ~spare, 4'b1000);
    env.expect_error(1'b1, snap_addr(SPARE_ROW, 3), ~spare, 4'b0000);
    env.read_expect(snap_addr(SPARE_ROW, 3), spare, '1, "snapshot word after refused partial writes");

    // the mark written back ahead of the training start, placed on the block grid of the DATA
    // entry, because a stop does not come at a block end
    grid = env.state_since;
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    env.read(snap_addr(HEADER_ROW, 2), mark_word);
    expect_snap_valid(env, 1'b1, "in IDLE after the stop");
    quiet_partner(env);
    agcs = env.entries[ST_AGC];
    env.clk_cycles(block_cycles);
    while ((env.cycles - grid) % block_cycles < 2 || (env.cycles - grid) % block_cycles > 6)
      @(negedge env.line_vif.clk);
    block_start = env.cycles - (env.cycles - grid) % block_cycles;
    env.raw(1'b1, REG_CMD, 32'h1 << CMD_START, 4'hF, value, resp, 0);
    if (resp != APB_OKAY) fail($sformatf("CMD.START: %s", resp.name()));
    env.write(snap_addr(HEADER_ROW, 2), mark_word);
    written = env.cycles;
    if (env.entries[ST_AGC] != agcs || written > block_start + block_cycles - 8) begin
      fail("the mark write did not complete well ahead of the block end that starts the training");
      return;
    end
    wait_entry(env, ST_AGC, agcs, 2 * block_cycles, ok);
    if (!ok) return;
    $display("RESULTS of spec_window_rules at %s: START in the block from cycle %0d, mark written back by cycle %0d, AGC entered in cycle %0d",
             rate_name(slow), block_start, written, env.state_since);
    env.read(REG_STATUS, value);
    check(value[3:0] == ST_AGC && !value[STATUS_SNAP_VALID], $sformatf(
          "STATUS 0x%08h in AGC, the restart should have undone the mark written before it",
          value));

    // the mark written in the new training
    env.write(snap_addr(HEADER_ROW, 2), mark_word);
    expect_snap_valid(env, 1'b1, "after the mark was written in AGC");
    env.read_expect(snap_addr(HEADER_ROW, 2), mark_word, '1, "header mark word in AGC");
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
  endtask

endpackage

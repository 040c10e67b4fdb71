// Top-level tests of the cases found in the design review.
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
      "agc_window":
      fork
        agc_window(env);
      join
      "freeze_hold":
      fork
        freeze_hold(env);
      join
      "refill":
      fork
        refill(env);
      join
      "freeze_rate":
      fork
        freeze_rate(env);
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

  // HELD AGC GAIN
  // The bench sums the gain codes that the converter takes while agc_average is high. Where the
  // average falls after a power of two of symbols every pair must hold their mean, frozen or
  // not, and after any other count its last gain.
  typedef struct {
    int                   count;
    bit                   mean;
    logic [NUM_PAIRS-1:0] frozen;  // in the cycle where the mean is taken
    int                   held[NUM_PAIRS];
    int                   expected[NUM_PAIRS];
  } window_end_t;

  window_end_t window_ends[$];
  localparam int GAIN_ONE = 512;  // AGC gain code of 1.0
  bit window_watch;

  task automatic watch_windows(abt_env env);
    longint                          sum  [NUM_PAIRS];
    int                              count;
    bit                              was_on;
    logic [NUM_PAIRS-1:0][AGC_W-1:0] last;
    window_end_t                     w;
    bit                              restart;
    foreach (sum[p]) sum[p] = 0;
    count  = 0;
    was_on = 0;
    while (window_watch) begin
      @(negedge env.line_vif.clk);
      if (env.line_vif.agc_average === 1'b1) begin
        if (env.line_vif.conv_strobe === 1'b1) begin
          count++;
          for (int p = 0; p < NUM_PAIRS; p++) sum[p] += longint'(env.line_vif.agc_gain[p]);
        end
        was_on = 1;
      end else if (was_on) begin
        w.count  = count;
        w.mean   = (count != 0) && ((count & (count - 1)) == 0);
        w.frozen = env.line_vif.conv_freeze;
        last     = env.line_vif.agc_gain;
        @(negedge env.line_vif.clk);
        // a fallback enters LISTEN, where training starts again from a gain of 1.0
        restart = env.line_vif.link_state == ST_LISTEN;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          w.held[p] = int'(env.line_vif.agc_gain[p]);
          w.expected[p] = restart ? GAIN_ONE : w.mean ? int'(sum[p] / longint'(count)) :
              int'(last[p]);
          check(w.held[p] == w.expected[p], $sformatf(
                "pair %0d holds gain %0d after an average of %0d symbols, expected %0d (%s)",
                p,
                w.held[p],
                count,
                w.expected[p],
                restart ? "restart" : w.mean ? "mean" : "last gain"
                ));
        end
        $display("RESULTS of agc_window (make test): average of %0d symbols, frozen 0x%h, gains %0d %0d %0d %0d, %s %0d %0d %0d %0d",
                 count, w.frozen, w.held[0], w.held[1], w.held[2], w.held[3],
                 restart ? "restarts" : w.mean ? "means" : "last gains", w.expected[0], w.expected[1], w.expected[2],
                 w.expected[3]);
        window_ends.push_back(w);
        foreach (sum[p]) sum[p] = 0;
        count  = 0;
        was_on = 0;
      end
    end
  endtask

  // One or two ADC samples of a pair at a rail
  task automatic clip_once(abt_env env, int pair);
    env.frontend.override_value[pair] = rand_range(1) ? 2047 : -2048;
    env.frontend.override_on[pair] = 1'b1;
    env.clk_cycles(abt_top_corner_tests_pkg::block_cycles / BLOCK_LEN);
    env.frontend.override_on[pair] = 1'b0;
  endtask

  // From IDLE to the start of TIMING, the partner silent until SILENT
  task automatic to_timing(input abt_env env, input logic [31:0] limit, output bit ok);
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_SILENT, 2000 * abt_top_corner_tests_pkg::block_cycles, ok);
    if (!ok) return;
    if (limit != '0) env.write(REG_LIMIT, limit);
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(16 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    wait_in(env, ST_TIMING, 8 * abt_top_corner_tests_pkg::block_cycles, ok);
  endtask

  // Waits for the monitor to see the next window end.
  task automatic next_window_end(input abt_env env, input int seen, output bit ok);
    longint limit;
    limit = env.cycles + 80 * abt_top_corner_tests_pkg::block_cycles;
    while (window_ends.size() == seen && env.cycles < limit) @(negedge env.line_vif.clk);
    ok = window_ends.size() > seen;
    if (!ok) fail("no end of an AGC average within 80 blocks");
  endtask

  // A master at 5G on the 100 m channel. The AGC window of TIMING averages its last 32 blocks.
  // A clip in its last blocks leaves the pair frozen as the mean is taken, a stop cuts a later
  // window at a random cycle, and a timeout of TIMING after 48 blocks cuts one after 16.
  task automatic agc_window(abt_env env);
    localparam logic [31:0] SHORT_GEAR_ECHO = 32'h0101_48E6;  // 16 blocks per gear
    localparam logic [31:0] SHORT_GEAR_NEXT = 32'h0101_4906;
    localparam logic [31:0] TIMING_LIMIT = 32'h0040_0030;  // 48 blocks, AGC_BLOCKS 64
    bit          ok;
    int          pair;
    int          seen;
    longint      entry;
    logic [31:0] value;
    abt_top_corner_tests_pkg::block_cycles = BLOCK_CYCLES;
    if (!env.use_channel("ref100m", "5g")) begin
      fail("channel ref100m_5g not found");
      return;
    end
    env.start();
    env.reset_both();
    env.write(REG_MODE, 32'h0000_0800);
    window_ends.delete();
    window_watch = 1;
    fork
      watch_windows(env);
    join_none

    // clip on one pair 57 to 62 blocks into TIMING, with the register defaults
    to_timing(env, '0, ok);
    if (!ok) return;
    entry = env.state_since;
    pair = rand_range(NUM_PAIRS - 1);
    env.clk_cycles(int'(entry + (57 + rand_range(5)) * BLOCK_CYCLES + rand_range(BLOCK_CYCLES - 1)
                       - env.cycles));
    note($sformatf("pair %0d clips %0d cycles into TIMING", pair, env.cycles - entry));
    clip_once(env, pair);
    seen = window_ends.size();
    next_window_end(env, seen, ok);
    if (!ok) return;
    check(window_ends[seen].count == 32 * BLOCK_LEN, $sformatf(
          "the average of TIMING spans %0d symbols, 32 blocks expected", window_ends[seen].count));
    check(window_ends[seen].frozen[pair], $sformatf(
          "pair %0d was not frozen as the mean was taken, so the case was not reached", pair));

    // stop in the averaging blocks of the next TIMING
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 8 * BLOCK_CYCLES, ok);
    if (!ok) return;
    env.write(REG_GEAR + 16'(4 * GEAR_ECHO), SHORT_GEAR_ECHO);
    env.write(REG_GEAR + 16'(4 * GEAR_NEXT), SHORT_GEAR_NEXT);
    to_timing(env, '0, ok);
    if (!ok) return;
    entry = env.state_since;
    env.clk_cycles(int'(entry + (32 + rand_range(31)) * BLOCK_CYCLES + rand_range(BLOCK_CYCLES - 1)
                       - env.cycles));
    note($sformatf("stop %0d cycles into TIMING", env.cycles - entry));
    seen = window_ends.size();
    env.command(CMD_STOP);
    next_window_end(env, seen, ok);
    if (!ok) return;
    check(window_ends[seen].frozen == '1, "a pair not frozen as the stop cut the average");
    check(window_ends[seen].count < 32 * BLOCK_LEN, "the stop did not cut the average short");
    wait_in(env, ST_IDLE, 8 * BLOCK_CYCLES, ok);
    if (!ok) return;

    // fallback from TIMING at its block limit, 16 blocks into the average
    to_timing(env, TIMING_LIMIT, ok);
    if (!ok) return;
    seen = window_ends.size();
    irq_clear(env);
    next_window_end(env, seen, ok);
    if (!ok) return;
    check(env.line_vif.link_state == ST_LISTEN, "TIMING did not fall back to LISTEN");
    check(window_ends[seen].count == 16 * BLOCK_LEN, $sformatf(
          "the fallback cut the average after %0d symbols, 16 blocks expected",
          window_ends[seen].count));
    irq_expect(env, irq_bit(IRQ_TIMEOUT) | irq_bit(IRQ_FALLBACK), '0, "timeout of TIMING");
    window_watch = 0;
    env.clk_cycles(2);
  endtask

  // FREEZE HOLD
  // A master on the 100 m channel with FREEZE.HOLD as given (+hold) and every other register at
  // reset. Single clips in ECHO, NEXT and the AGC window of TIMING must find their pair frozen
  // at the converter from the cancelled sample of each clipped ADC sample until the AGC update
  // three symbols later, so neither the DC trim nor the AGC takes it. The lag of the cancelled
  // signal behind the ADC is measured by the bench in TIMING, with the partner on the line.
  localparam int AGC_SYMBOLS = 3;  // r to the gain update, in symbols

  task automatic freeze_hold(abt_env env);
    bit          slow;
    bit          ok;
    int          hold;
    int          lag;
    int          clips;
    int          margin;
    int          run;
    longint      stamp;
    logic [31:0] value;
    slow = slow_rate(arg_string("rate", "5g"));
    hold = arg_int("hold", slow ? 4 : 6);
    abt_top_corner_tests_pkg::block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    if (!env.use_channel("ref100m", rate_name(slow))) begin
      fail({"channel ref100m_", rate_name(slow), " not found"});
      return;
    end
    env.start();
    env.reset_both();
    env.write(REG_MODE, slow ? 32'h0000_0801 : 32'h0000_0800);
    env.read(REG_FREEZE, value);
    value[7:0] = 8'(hold);
    env.write(REG_FREEZE, value);
    env.read_expect(REG_FREEZE, value, '1, "FREEZE after a write of HOLD");
    env.frontend.freeze_log = new[1 << 20];
    quiet_partner(env);
    env.command(CMD_START);

    // four clips in ECHO and four in NEXT, 20 to 27 blocks apart
    for (int state = 0; state < 2; state++) begin
      wait_in(env, (state == 0) ? ST_ECHO : ST_NEXT, 1100 * abt_top_corner_tests_pkg::block_cycles,
              ok);
      if (!ok) return;
      env.symbols(100 * BLOCK_LEN);
      repeat (4) begin
        clip_once(env, rand_range(NUM_PAIRS - 1));
        env.symbols(20 * BLOCK_LEN + rand_range(7 * BLOCK_LEN));
      end
    end
    wait_in(env, ST_SILENT, 1100 * abt_top_corner_tests_pkg::block_cycles, ok);
    if (!ok) return;
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(16 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    wait_in(env, ST_TIMING, 8 * abt_top_corner_tests_pkg::block_cycles, ok);
    if (!ok) return;

    // three clips in the AGC window, then the lag
    env.symbols(4 * BLOCK_LEN);
    repeat (3) begin
      clip_once(env, rand_range(NUM_PAIRS - 1));
      env.symbols(16 * BLOCK_LEN + rand_range(BLOCK_LEN - 1));
    end
    env.symbols(20 * BLOCK_LEN);
    lag = env.frontend.find_lag(env.frontend.count - 1100, 1024, 1023);
    if (lag < 0) return;
    note($sformatf("cancelled signal follows its ADC sample by %0d symbols", lag));

    clips  = 0;
    margin = 1 << 30;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      foreach (env.frontend.override_index[p][i]) begin
        stamp = env.frontend.override_index[p][i] + lag;
        run = 0;
        while (run < 4096 && env.frontend.freeze_log[(stamp+run)%(1<<20)][p]) run++;
        check(run > AGC_SYMBOLS, $sformatf(
              "pair %0d free %0d symbols after the cancelled sample of its clip at ADC sample %0d, FREEZE.HOLD %0d",
              p,
              run,
              env.frontend.override_index[p][i],
              hold
              ));
        if (run - AGC_SYMBOLS - 1 < margin) margin = run - AGC_SYMBOLS - 1;
        clips++;
      end
    end
    check(clips >= 11, $sformatf("only %0d clipped samples logged", clips));
    $display("RESULTS of freeze_hold (make test): %s, FREEZE.HOLD %0d, %0d clipped samples, lag %0d symbols, the freeze outlasts the AGC update by %0d symbols at least",
             rate_name(slow), hold, clips, lag, margin);
  endtask

  // REFILL AFTER A RESTORE
  // A master trained on the control path (10 m cable) captures and takes a fast retrain. The monitor of the
  // testbench keeps the words that every sweep reads and the estimate of every receive block.
  // The expected cycles come from the latency table of the update note (sweep and first r of a
  // block), the write timing of a sweep (cycle 5 of slot 63) and the pass four cycles after the
  // last merged word (snapshot note, Load). The last sweep that reads a word other than those
  // held at DATA entry must be the one that merges the last load block, every sweep after it
  // must read restored words only, and the block of the first such sweep must be the first
  // block after the load that the canceller sum cancels. No block whose sweep read a word of
  // the old set in RESTORE may be cancelled.
  localparam int SWEEP_START_5G = 119;  // first TX slot of sweep m after the start of block m
  localparam int SWEEP_START_2G5 = 183;
  localparam int FIRST_R_5G = 297;  // first r of block m after its start
  localparam int FIRST_R_2G5 = 356;
  localparam int SWEEP_LAST_WRITE = 5 + 63;  // write of slot 63 after the first TX slot
  localparam int PASS_AFTER_WRITE = 4;

  // r to the square of the MSE: AGC, rest of the FFE window, equalizer and the square register
  function automatic int r_to_square(bit slow);
    return slow ? 4 + 62 + 15 + 1 : 2 + 31 + 8 + 1;
  endfunction

  // Block name against the pass block P, such as P-1 or P+0
  function automatic string block_name(int block);
    int offset;
    offset = block - refill_pass_block;
    return $sformatf("P%s%0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
  endfunction

  function automatic int r_to_pcs(bit slow);
    return slow ? 4 + 62 + 15 + 64 : 2 + 31 + 8 + 33;
  endfunction

  task automatic refill(abt_env env);
    bit          slow;
    bit          ok;
    int          epoch;
    int          cycles;
    int          sweeps;
    int          last_stale;
    int          first;
    int          first_block;
    int          found;
    int          stale         [$];
    int unsigned restores;
    int unsigned datas;
    longint      pass;
    longint      first_r;
    longint      square;
    longint      mean_start;
    longint      mean_end;
    slow = link_slow();
    watchdog_limit = 3_000_000;
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    cycles = abt_top_corner_tests_pkg::block_cycles;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.symbols(8 * BLOCK_LEN);
    refill_monitor_start();
    env.symbols(4 * BLOCK_LEN);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    void'(retrain_soon(env));
    wait_entry(env, ST_RESTORE, restores, 3 * cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    env.clk_cycles(6 * cycles);
    refill_on = 1'b0;
    if (refill_pass_at < 0 || refill_data_at < 0) begin
      fail("the monitor saw no pass or no DATA entry");
      return;
    end
    pass = refill_pass_at;
    check(refill_read_mismatches == 0, $sformatf(
          "%0d coefficient reads differ from the words last written", refill_read_mismatches));

    // words of each sweep that differ from the set at DATA entry
    sweeps = (refill_sweeps.size() < refill_reads.size() / NUM_SLOTS) ? refill_sweeps.size() :
        refill_reads.size() / NUM_SLOTS;
    last_stale = -1;
    for (int i = 0; i < sweeps; i++) begin
      int count;
      count = 0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        coef_word_t read_word;
        coef_word_t final_word;
        read_word  = refill_reads[i*NUM_SLOTS+slot];
        final_word = refill_final[slot];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (read_word[lane] != final_word[lane]) count++;
        end
      end
      stale.push_back(count);
      if (count != 0 && refill_sweeps[i].start < refill_data_at) last_stale = i;
    end
    if (last_stale < 0 || last_stale + 1 >= sweeps) begin
      fail("no sweep read the old set, or none followed the last one that did");
      return;
    end
    first = last_stale + 1;
    first_block = refill_sweeps[first].block;

    $display("RESULTS of refill at %s: pass in the last cycle of block P, DATA %0d cycles after the pass",
             rate_name(slow), refill_data_at - pass);
    $display("block  sweep start  words of the old set  estimate  first r");
    foreach (refill_blocks[b]) begin
      int sweep_index;
      string sweep_text;
      sweep_index = -1;
      for (int i = 0; i < sweeps; i++) if (refill_sweeps[i].block == refill_blocks[b].block) sweep_index = i;
      if (refill_blocks[b].block < refill_pass_block - 14) continue;
      sweep_text = (sweep_index < 0) ? "           -                     -" :
          $sformatf("%12d  %20d", refill_sweeps[sweep_index].start - pass, stale[sweep_index]);
      $display("%5s  %s  %8s  %7d", block_name(refill_blocks[b].block), sweep_text,
               refill_blocks[b].estimate ? "yes" : "no", refill_blocks[b].first_r - pass);
      // a block whose sweep in RESTORE read a word of the old set is not cancelled
      if (sweep_index >= 0 && stale[sweep_index] != 0 &&
          refill_sweeps[sweep_index].start > refill_restore_at) begin
        check(!refill_blocks[b].estimate, $sformatf(
              "block %s was cancelled, but its sweep read %0d words of the old set",
              block_name(refill_blocks[b].block), stale[sweep_index]));
      end
    end

    // the sweep timing
    $display("RESULTS of refill at %s: last sweep reading the old set starts %0d cycles after the pass (block %s), %0d old words",
             rate_name(slow), refill_sweeps[last_stale].start - pass,
             block_name(refill_sweeps[last_stale].block), stale[last_stale]);
    $display("RESULTS of refill at %s: first sweep reading only restored words starts %0d cycles after the pass (block %s)",
             rate_name(slow), refill_sweeps[first].start - pass, block_name(first_block));
    check(refill_sweeps[last_stale].start == pass - PASS_AFTER_WRITE - SWEEP_LAST_WRITE, $sformatf(
          "the last sweep with old words starts %0d cycles after the pass, %0d expected",
          refill_sweeps[last_stale].start - pass, -PASS_AFTER_WRITE - SWEEP_LAST_WRITE));
    check(refill_sweeps[first].start == refill_sweeps[last_stale].start + cycles,
          "the first sweep of restored words is not the next sweep");
    check(refill_sweeps[first].start == pass + 1 - longint'(refill_pass_block + 1 - first_block) *
          cycles + (slow ? SWEEP_START_2G5 : SWEEP_START_5G), $sformatf(
          "sweep of block %s starts %0d cycles after the pass, off the update's latency table",
          block_name(first_block), refill_sweeps[first].start - pass));

    // the first cancelled block, and every later one up to DATA
    found = 0;
    first_r = -1;
    foreach (refill_blocks[b]) begin
      if (refill_blocks[b].block >= first_block && refill_blocks[b].first_r >= 0 &&
          refill_blocks[b].first_r < refill_data_at) begin
        check(refill_blocks[b].estimate, $sformatf(
              "block %s after the first restored sweep has no estimate",
              block_name(refill_blocks[b].block)));
      end
      if (refill_blocks[b].block == first_block) begin
        found = 1;
        first_r = refill_blocks[b].first_r;
      end
      if (refill_blocks[b].block == first_block - 1 && refill_blocks[b].first_r > refill_restore_at) begin
        check(!refill_blocks[b].estimate, "the block before the first restored sweep was cancelled");
      end
    end
    if (!found || first_r < 0) begin
      fail("no receive block of the first restored sweep");
      return;
    end
    $display("RESULTS of refill at %s: first r of block %s %0d cycles after the pass, its first symbol with a whole FFE window at the PCS %0d cycles after the pass",
             rate_name(slow), block_name(first_block), first_r - pass,
             first_r - pass + r_to_pcs(slow));
    check(first_r == pass + 1 - longint'(refill_pass_block + 1 - first_block) * cycles +
          (slow ? FIRST_R_2G5 : FIRST_R_5G), $sformatf(
          "first r of block %s %0d cycles after the pass, off the update's latency table",
          block_name(first_block), first_r - pass));

    // what the MSE holds at DATA entry
    square = first_r + r_to_square(slow);
    mean_start = -1;
    mean_end = -1;
    foreach (refill_mean_ends[i]) begin
      if (refill_mean_ends[i] < refill_data_at) begin
        mean_end = refill_mean_ends[i];
        foreach (refill_mean_starts[j]) begin
          if (refill_mean_starts[j] <= mean_end) mean_start = refill_mean_starts[j];
        end
      end
    end
    $display("RESULTS of refill at %s: at DATA entry the short-term MSE has taken %0d symbols with a whole FFE window of cancelled samples, the block MSE spans %0d to %0d cycles after the pass, from %0d cycles",
             rate_name(slow), (refill_data_at - square) / (cycles / BLOCK_LEN), mean_start - pass,
             mean_end - pass, square - pass);
    check(mean_start >= square, "the block MSE at DATA entry holds a symbol of a block left uncancelled");

    // stage times of the first restored block, from its start
    begin
      longint origin;
      origin = pass + 1 - longint'(refill_pass_block + 1 - first_block) * cycles;
      $display("RESULTS of refill at %s: block %s from its start: sweep %0d, output spectrum %0d, estimate %0d, first r %0d, error spectrum %0d",
               rate_name(slow), block_name(first_block),
               refill_sweeps[first].start - origin,
               refill_out_at.exists(first_block) ? refill_out_at[first_block] - origin : -1,
               refill_estimate_at.exists(first_block) ? refill_estimate_at[first_block] - origin : -1,
               first_r - origin,
               refill_error_at.exists(first_block) ? refill_error_at[first_block] - origin : -1);
    end
  endtask

  // FREEZE HOLD ACROSS A RATE CHANGE
  // A master trained on the control path (10 m cable) at one rate (+rate, 2.5G unless given)
  // with FREEZE.HOLD at 4 (+hold) is given the other rate and a retrain request, which the
  // sequencer refuses after one block of RESTORE. As the sequencer sees the flags, pair 0 clips
  // early in that block, pair 1 in its second to last symbol and pair 2 in its last, and pair 3
  // not at all. The canceller sum reads blocks from before the pipeline restart back at
  // the new rate, so a clipped sample can reach the converter after the restart, at the rail
  // and without an estimate. Its pair must then be frozen at the converter from that sample to
  // the AGC update AGC_SYMBOLS samples later.
  localparam int RATE_CLIP_PAIRS = 3;
  localparam int RAIL_R = 16 * 2000;  // the cancelled sample of a rail sample, s11.4
  localparam int RATE_WATCH_BLOCKS = 8;  // new-rate blocks after the restart

  bit     rate_watch_done;
  longint rate_arrival[NUM_PAIRS];  // cycles from the restart to the pair's first rail sample
  int     rate_rails[NUM_PAIRS];
  int     rate_frozen[NUM_PAIRS];  // frozen samples from the rail sample on, up to AGC_SYMBOLS + 1
  real    rate_power[RATE_WATCH_BLOCKS];  // sum of r squared in ADC LSB, per block of r
  int     rate_samples[RATE_WATCH_BLOCKS];  // samples of every pair in that sum

  // Watches r at the converter from the first cycle of LISTEN after a RESTORE.
  task automatic watch_rate_rails(abt_env env, int new_block);
    int     after[NUM_PAIRS];  // samples since the rail sample, -1 before it
    int     count;  // cancelled samples since the restart
    int     block;
    int     value;
    longint since;
    bit     in_restore;
    foreach (after[p]) begin
      after[p] = -1;
      rate_arrival[p] = -1;
      rate_rails[p] = 0;
      rate_frozen[p] = 0;
    end
    foreach (rate_power[b]) begin
      rate_power[b] = 0.0;
      rate_samples[b] = 0;
    end
    in_restore = 0;
    count = 0;
    while (!(in_restore && env.line_vif.link_state == ST_LISTEN)) begin
      @(negedge env.line_vif.clk);
      if (env.line_vif.link_state == ST_RESTORE) in_restore = 1;
    end

    for (since = 0; since < longint'(RATE_WATCH_BLOCKS * new_block); since++) begin
      if (env.line_vif.cancelled_valid === 1'b1 && count < RATE_WATCH_BLOCKS * BLOCK_LEN) begin
        block = count / BLOCK_LEN;
        count++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          value = int'($signed(env.line_vif.cancelled[p]));
          if (value < RAIL_R && value > -RAIL_R) begin
            rate_power[block] += (real'(value) / 16.0) ** 2;
            rate_samples[block]++;
          end else begin
            rate_rails[p]++;
            if (after[p] < 0) begin
              rate_arrival[p] = since;
              after[p] = 0;
            end
          end
          if (after[p] >= 0 && after[p] <= AGC_SYMBOLS) begin
            if (env.line_vif.conv_freeze[p]) rate_frozen[p]++;
            after[p]++;
          end
        end
      end
      @(negedge env.line_vif.clk);
    end
    rate_watch_done = 1;
  endtask

  task automatic freeze_rate(abt_env env);
    bit          from_slow;
    bit          ok;
    int          hold;
    int          old_block;
    int          new_block;
    int          per_symbol;
    int          latency;
    int          waited;
    int          phase;
    int          flag_parity;
    int          clip_phase[RATE_CLIP_PAIRS];
    int          flag_phase[NUM_PAIRS];
    logic [31:0] freeze;
    abt_top_corner_tests_pkg::watchdog_limit = 3_000_000;
    from_slow = slow_rate(arg_string("rate", "2g5"));
    hold = arg_int("hold", 4);
    setup(env, "short10m", from_slow, 16'hFFFF, ok);
    if (!ok) return;
    old_block = abt_top_corner_tests_pkg::block_cycles;
    new_block = from_slow ? BLOCK_LEN : 2 * BLOCK_LEN;
    per_symbol = old_block / BLOCK_LEN;
    env.read(REG_FREEZE, freeze);
    freeze[7:0] = 8'(hold);
    env.write(REG_FREEZE, freeze);

    // cycles from the override at the ADC to the clip flag, on pair 0 in DATA
    do @(negedge env.line_vif.clk); while (env.line_vif.block_start !== 1'b1);
    env.clk_cycles(40);
    env.frontend.override_value[0] = 2047;
    env.frontend.override_on[0] = 1'b1;
    latency = 0;
    while (env.line_vif.conv_clip[0] !== 1'b1 && latency < 16) begin
      @(negedge env.line_vif.clk);
      latency++;
      if (latency == per_symbol) env.frontend.override_on[0] = 1'b0;
    end
    env.frontend.override_on[0] = 1'b0;
    if (latency >= 16 || latency < per_symbol) begin
      fail($sformatf("no clip flag within 16 cycles of a rail sample (%0d)", latency));
      return;
    end
    note($sformatf("clip flag %0d cycles after the rail sample was set", latency));
    env.symbols(16 * BLOCK_LEN);

    // the other rate, then the request
    env.write(REG_MODE, mode_word() | 32'(!from_slow));
    env.symbols(8 * BLOCK_LEN);
    rate_watch_done = 0;
    fork
      watch_rate_rails(env, new_block);
    join_none
    env.retrain_cycle = env.cycles + 8;
    waited = 0;
    while (env.line_vif.link_state != ST_RESTORE && waited < 3 * old_block) begin
      @(negedge env.line_vif.clk);
      waited++;
    end
    if (env.line_vif.link_state != ST_RESTORE || env.line_vif.block_start !== 1'b1) begin
      fail("RESTORE not entered at a block start within three blocks of the request");
      return;
    end

    // Rail samples timed so that the flags fall on the chosen symbols of the RESTORE block. At
    // 2.5G a flag spans the two cycles of a symbol, and the last one runs into the next block.
    flag_parity = (40 + latency) % per_symbol;
    clip_phase = '{16 + flag_parity, old_block - 2 * per_symbol + flag_parity,
                   old_block - per_symbol + flag_parity};
    foreach (flag_phase[p]) flag_phase[p] = -1;
    for (phase = 0; phase < old_block + 16; phase++) begin
      for (int p = 0; p < RATE_CLIP_PAIRS; p++) begin
        env.frontend.override_value[p] = (p % 2 == 0) ? 2047 : -2048;
        env.frontend.override_on[p] = phase >= clip_phase[p] - latency &&
            phase < clip_phase[p] - latency + per_symbol;
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (env.line_vif.conv_clip[p] === 1'b1 && flag_phase[p] < 0) flag_phase[p] = phase;
      end
      if (phase == old_block) begin
        check(env.line_vif.link_state == ST_LISTEN && env.line_vif.block_start === 1'b1,
              $sformatf("state %0d after one block of RESTORE, LISTEN expected",
                        env.line_vif.link_state));
      end
      @(negedge env.line_vif.clk);
    end
    for (int p = 0; p < RATE_CLIP_PAIRS; p++) env.frontend.override_on[p] = 1'b0;
    for (int p = 0; p < RATE_CLIP_PAIRS; p++) begin
      check(flag_phase[p] == clip_phase[p], $sformatf(
            "pair %0d: clip flag in cycle %0d of RESTORE, %0d wanted, so the case was not reached",
            p, flag_phase[p], clip_phase[p]));
    end
    check(flag_phase[NUM_PAIRS-1] < 0, "a clip flag on the pair that did not clip");

    // the clipped samples at the converter after the restart
    while (!rate_watch_done) @(negedge env.line_vif.clk);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p >= RATE_CLIP_PAIRS) begin
        check(rate_rails[p] == 0, $sformatf(
              "pair %0d: %0d rail samples at the converter without a clip", p, rate_rails[p]));
        continue;
      end
      if (rate_arrival[p] < 0) begin
        fail($sformatf(
             "pair %0d: its clipped sample did not reach the converter within %0d blocks of the restart, so the hold was not tried",
             p, RATE_WATCH_BLOCKS));
        continue;
      end
      $display("RESULTS of freeze_rate (make test): %s to %s, FREEZE.HOLD %0d, pair %0d clipped in cycle %0d of RESTORE reached the converter %0d cycles after the restart (%0d after its flag), frozen for %0d of the %0d samples up to its AGC update",
               rate_name(from_slow), rate_name(!from_slow), hold, p, clip_phase[p],
               rate_arrival[p], rate_arrival[p] + old_block - clip_phase[p], rate_frozen[p],
               AGC_SYMBOLS + 1);
      check(rate_rails[p] == 1, $sformatf(
            "pair %0d: %0d rail samples at the converter after the restart, one expected", p,
            rate_rails[p]));
      check(rate_frozen[p] == AGC_SYMBOLS + 1, $sformatf(
            "pair %0d free at the converter within %0d samples of its clipped sample, FREEZE.HOLD %0d",
            p, AGC_SYMBOLS, hold));
    end
    begin
      string text;
      text = "";
      for (int b = 0; b < RATE_WATCH_BLOCKS; b++) begin
        text = {text, $sformatf(" %0d/%0.0f", rate_samples[b],
                                rate_samples[b] > 0 ? rate_power[b] / rate_samples[b] : 0.0)};
      end
      $display("RESULTS of freeze_rate (make test): cancelled samples of the four pairs and their mean square in ADC LSB^2 in each block of r after the restart, rail samples left out:%s",
               text);
    end
    check(env.line_vif.link_state == ST_LISTEN, "the link left LISTEN");
  endtask

endpackage

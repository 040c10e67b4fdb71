// Top-level corner-case tests of abt_top, run by name from the testbench.
package abt_top_corner_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  localparam logic [15:0] SNAP_MARK = 16'hA55A;
  localparam int HEADER_ROW = 240;
  localparam int SPARE_ROW = 250;
  localparam int PAIR_RECORD = 56;
  localparam int NUM_RECORDS = 60;
  localparam int RESTORE_LIMIT = 1536;  // cycles from request to DATA at 5G
  localparam int RESTORE_LIMIT_2G5 = 1600;  // cycles from request to pcs_rx_valid_o at 2.5G
  localparam int SKIP_LIMIT = 448;  // the same after a capture boundary
  localparam int RETRAIN_PIN_DELAY = 1;  // pcs_retrain_i reaches the sequencer a cycle late
  localparam logic [31:0] IRQ_ALL = 32'h0000_07FF;
  localparam longint BLOCK = BLOCK_LEN;  // signed copy for index arithmetic

  typedef struct {
    longint      start;
    longint      stop;
    logic [31:0] status;
  } poll_t;

  localparam int SETTLE_BLOCKS = 400;  // about three long-term MSE time constants
  localparam int RECOVERY_SYMBOLS = 4096;  // MSE back within 1 dB after this
  localparam real RECOVERY_DB = 1.0;
  localparam int CLEAN_SYMBOLS = 8192;  // error-free window after a recovery
  localparam real JUMP_MARGIN_DB = 6.0;  // a lost pair's block MSE over its jump level
  // Blocks of held constraint launches between a capture command and the earliest boundary
  localparam int CAPTURE_LEAD_5G = 5;
  localparam int CAPTURE_LEAD_2G5 = 2;

  int block_cycles = 64;

  // First boundary at which a capture commanded in the block from command_block can start
  function automatic longint capture_boundary(longint command_block);
    return command_block + (1 + ((block_cycles == 64) ? CAPTURE_LEAD_5G : CAPTURE_LEAD_2G5))
        * block_cycles;
  endfunction
  bit full_training;  // reset gears and EQ threshold instead of the short schedule
  bit defaults;  // every register at reset but the rate, full training
  bit model_dump;  // the next setup dumps the converter samples for the model

  int echo_parts = NUM_ECHO_PARTS;  // MODE.ECHO_PARTS of the link and of its snapshot

  // MODE with the partition count in use, and LMS alone in EQ where the gears are shortened
  function automatic logic [31:0] mode_word();
    return (32'(echo_parts) << 8) | (defaults ? 32'h0 : 32'h0000_0004);
  endfunction

  // Every test runs in a process of its own, which Verilator compiles as a coroutine of its own.
  // In a single coroutine the helpers inlined into every test made one C++ function of over
  // 150,000 lines, whose compile did not finish within half an hour.
  task automatic run(abt_env env, string name);
    defaults = arg_int("defaults", 0) != 0;
    full_training = defaults;
    case (name)
      "retrain_rate_down":
      fork
        retrain_rate(env, 1'b0);
      join
      "retrain_rate_up":
      fork
        retrain_rate(env, 1'b1);
      join
      "retrain_capture":
      fork
        retrain_capture(env);
      join
      "snap_corrupt":
      fork
        snap_corrupt(env);
      join
      "snap_window_busy":
      fork
        snap_window_busy(env);
      join
      "clip_burst":
      fork
        clip_burst(env);
      join
      "cable_swap":
      fork
        cable_swap(env);
      join
      "restore_recheck":
      fork
        restore_recheck(env);
      join
      "thp_commit_race":
      fork
        thp_commit_race(env);
      join
      "retrain_trained":
      fork
        retrain_trained(env);
      join
      "mse_jump":
      fork
        mse_jump(env);
      join
      "mse_step":
      fork
        mse_step(env);
      join
      "retrain_sweep":
      fork
        retrain_sweep(env);
      join
      "restore_stop":
      fork
        restore_stop(env);
      join
      "jump_stop":
      fork
        jump_stop(env);
      join
      "jump_thaw":
      fork
        jump_thaw(env);
      join
      "snap_stale":
      fork
        snap_stale(env);
      join
      "wander_lift":
      fork
        wander_lift(env);
      join
      "tx_peak":
      fork
        tx_peak(env);
      join
      default: fail({"unknown test ", name});
    endcase
  endtask

  // BLOCK TIMING
  // Every state change happens at a block boundary and the rate changes only
  // with one, so the last change gives the block phase.
  function automatic longint phase(abt_env env);
    return (env.cycles - env.state_since) % block_cycles;
  endfunction

  function automatic bit slow_rate(string rate);
    return rate != "5g";
  endfunction

  function automatic string rate_name(bit slow);
    return slow ? "2g5" : "5g";
  endfunction

  // Cable and rate of the trained link, short10m at 5G unless given.
  function automatic string link_channel();
    return arg_string("channel", "short10m");
  endfunction

  function automatic bit link_slow();
    return slow_rate(arg_string("rate", "5g"));
  endfunction

  function automatic string other_channel(string channel);
    return channel == "short10m" ? "ref100m" : "short10m";
  endfunction

  task automatic wait_phase(abt_env env, int low, int high);
    while (!(phase(env) >= low && phase(env) <= high)) @(negedge env.line_vif.clk);
  endtask

  // Command write placed so that it executes inside one block. The capture
  // boundary of a CMD.CAPTURE is then the start of the next block.
  task automatic command_in_block(input abt_env env, input int bit_index,
                                  output longint block_start, output bit ok);
    logic      [31:0] rdata;
    apb_resp_e        resp;
    env.clk_cycles(block_cycles);
    wait_phase(env, 2, 6);
    block_start = env.cycles - phase(env);
    env.raw(1'b1, REG_CMD, 32'h1 << bit_index, 4'hF, rdata, resp, 0);
    if (resp != APB_OKAY) fail($sformatf("CMD bit %0d: %s", bit_index, resp.name()));
    ok = env.cycles <= block_start + block_cycles - 3;
    if (!ok) fail($sformatf("CMD bit %0d did not complete inside its block", bit_index));
  endtask

  // Block epoch of a block boundary seen from the bench.
  task automatic epoch_here(input abt_env env, output longint block_start, output int epoch);
    logic      [31:0] rdata;
    apb_resp_e        resp;
    epoch = -1;
    repeat (4) begin
      env.clk_cycles(block_cycles);
      wait_phase(env, 2, 6);
      block_start = env.cycles - phase(env);
      env.raw(1'b0, REG_EPOCH, '0, '0, rdata, resp, 0);
      if (resp == APB_OKAY && env.cycles <= block_start + block_cycles - 2) begin
        epoch = int'(rdata[15:0]);
        return;
      end
    end
    fail("EPOCH could not be read inside one block");
  endtask

  function automatic int epoch_of(longint cycle, longint block_start, int epoch);
    return int'(16'(epoch + (cycle - block_start) / block_cycles));
  endfunction

  // STATE HELPERS
  task automatic report_state(abt_env env);
    logic [31:0] status;
    logic [31:0] irq;
    env.read(REG_STATUS, status);
    env.read(REG_IRQ_STATUS, irq);
    note($sformatf("STATUS 0x%08h, IRQ_STATUS 0x%03h", status, irq[NUM_IRQ-1:0]));
  endtask

  task automatic wait_in(input abt_env env, input seq_state_e state, input longint max_cycles,
                         output bit ok);
    longint limit;
    limit = env.cycles + max_cycles;
    ok = 0;
    while (env.cycles < limit) begin
      if (env.line_vif.link_state == state) begin
        ok = 1;
        note($sformatf("link state %s", state.name()));
        return;
      end
      @(negedge env.line_vif.clk);
    end
    fail($sformatf(
         "link state %s not reached in %0d cycles, state is %0d",
         state.name(),
         max_cycles,
         env.line_vif.link_state
         ));
  endtask

  task automatic wait_entry(input abt_env env, input seq_state_e state,
                            input int unsigned count_before, input longint max_cycles,
                            output bit ok);
    longint limit;
    limit = env.cycles + max_cycles;
    ok = 0;
    while (env.cycles < limit) begin
      if (env.entries[state] > count_before) begin
        ok = 1;
        note($sformatf("link state %s entered", state.name()));
        return;
      end
      @(negedge env.line_vif.clk);
    end
    fail($sformatf(
         "no entry to %s in %0d cycles, state is %0d",
         state.name(),
         max_cycles,
         env.line_vif.link_state
         ));
    report_state(env);
  endtask

  // First cycle from now on with pcs_rx_valid_o high, -1 if none within max_cycles.
  task automatic wait_valid(input abt_env env, input longint max_cycles, output longint at);
    longint limit;
    limit = env.cycles + max_cycles;
    at = -1;
    while (env.cycles < limit) begin
      if (env.line_vif.rx_valid === 1'b1) begin
        at = env.cycles;
        return;
      end
      @(negedge env.line_vif.clk);
    end
    fail($sformatf("pcs_rx_valid_o still low after %0d cycles, state %0d", max_cycles,
                   env.line_vif.link_state));
  endtask

  // Waits for a later training state, and stops early on a fallback.
  task automatic wait_training(input abt_env env, input seq_state_e state,
                               input longint max_cycles, output bit ok);
    longint limit;
    limit = env.cycles + max_cycles;
    ok = 0;
    while (env.cycles < limit && env.line_vif.link_state != state) begin
      if (env.line_vif.link_state == ST_IDLE || env.line_vif.link_state == ST_LISTEN) break;
      @(negedge env.line_vif.clk);
    end
    ok = env.line_vif.link_state == state;
    if (ok) begin
      note($sformatf("link state %s", state.name()));
      return;
    end
    fail($sformatf("link state %s not reached, state is %0d", state.name(),
                   env.line_vif.link_state));
    report_state(env);
  endtask

  // Waits for a fallback, seen as the link back in IDLE or LISTEN.
  task automatic wait_fallback(input abt_env env, input longint max_cycles, output bit ok);
    longint limit;
    limit = env.cycles + max_cycles;
    ok = 0;
    while (env.cycles < limit) begin
      if (env.line_vif.link_state == ST_IDLE || env.line_vif.link_state == ST_LISTEN) begin
        ok = 1;
        note($sformatf("fallback to state %0d", env.line_vif.link_state));
        return;
      end
      @(negedge env.line_vif.clk);
    end
    fail($sformatf("no fallback in %0d cycles, state is %0d", max_cycles, env.line_vif.link_state));
    report_state(env);
  endtask

  // A fallback goes to LISTEN in either role.
  function automatic void check_fallback_state(abt_env env);
    check(env.line_vif.link_state == ST_LISTEN, $sformatf(
          "fallback went to state %0d, expected LISTEN", env.line_vif.link_state));
  endfunction

  // INTERRUPTS
  function automatic string irq_name(int index);
    irq_e irq;
    irq = irq_e'(index);
    return irq.name();
  endfunction

  task automatic irq_clear(abt_env env);
    env.write(REG_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic irq_expect(abt_env env, logic [31:0] set, logic [31:0] clear, string where);
    logic [31:0] value;
    env.read(REG_IRQ_STATUS, value);
    for (int i = 0; i < NUM_IRQ; i++) begin
      if (set[i] && !value[i]) fail($sformatf("%s: %s not raised", where, irq_name(i)));
      if (clear[i] && value[i]) fail($sformatf("%s: %s raised", where, irq_name(i)));
    end
  endtask

  function automatic logic [31:0] irq_bit(irq_e irq);
    return 32'h1 << irq;
  endfunction

  // SNAPSHOT WINDOW
  function automatic logic [15:0] snap_addr(int row, int word);
    return REG_SNAP + 16'(4 * (8 * row + word));
  endfunction

  // Header fields of the stored set.
  task automatic read_header(input abt_env env, input bit slow, output bit valid, output int epoch);
    logic [31:0] words[3];
    for (int w = 0; w < 3; w++) env.read(snap_addr(HEADER_ROW, w), words[w]);
    valid = words[2][15:0] == SNAP_MARK;
    epoch = int'(words[0][31:16]);
    if (valid) begin
      check(words[1][31] == slow, "snapshot header rate differs from the rate in use");
      check(words[1][30] == 1'b0, "snapshot header role is not master");
      check(words[1][29:26] == 4'(echo_parts), $sformatf(
            "snapshot header echo partitions %0d, MODE.ECHO_PARTS %0d", words[1][29:26],
            echo_parts));
    end
  endtask

  // The store's rows hold unknown values until written, so the id fields are
  // cleared first for report_records to read them.
  task automatic clear_record_ids(abt_env env);
    for (int id = 0; id < NUM_RECORDS; id++) env.write(snap_addr(4 * id, 6), '0);
  endtask

  // Records whose trailer carries their own id, counted by epoch, to tell
  // which records an incomplete capture wrote.
  task automatic report_records(abt_env env);
    logic  [31:0] side     [3];
    int           per_epoch[int];
    string        missing;
    string        text;
    int           epoch;
    missing = "";
    for (int id = 0; id < NUM_RECORDS; id++) begin
      env.read(snap_addr(4 * id, 6), side[0]);
      if (side[0][11:6] !== 6'(id)) begin
        missing = {missing, $sformatf(" %0d", id)};
        continue;
      end
      for (int r = 1; r < 3; r++) env.read(snap_addr(4 * id + r, 6), side[r]);
      epoch = int'({side[1][7:0], side[2][11:4]});
      if (per_epoch.exists(epoch)) per_epoch[epoch]++;
      else per_epoch[epoch] = 1;
    end
    text = "";
    foreach (per_epoch[e]) text = {text, $sformatf(" %0d at epoch %0d,", per_epoch[e], e)};
    note($sformatf("records with their id:%s none at:%s", text, missing));
  endtask

  // SNAPSHOT SET WRITTEN BY SOFTWARE
  typedef logic [203:0] row_t;

  function automatic logic [15:0] crc_rows(row_t rows[$]);
    logic [15:0] crc;
    bit          feedback;
    crc = 16'hFFFF;
    foreach (rows[r]) begin
      for (int b = 203; b >= 0; b--) begin
        feedback = crc[15] ^ rows[r][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h1021;
      end
    end
    return crc;
  endfunction

  // CRC-16/CCITT-FALSE of "123456789" is 0x29B1.
  function automatic bit crc_self_check();
    string        text;
    logic  [15:0] crc;
    bit           feedback;
    text = "123456789";
    crc  = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) begin
      for (int b = 7; b >= 0; b--) begin
        feedback = crc[15] ^ text[i][b];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc ^= 16'h1021;
      end
    end
    return crc == 16'h29B1;
  endfunction

  function automatic bit record_active(bit slow, int id);
    int part;
    if (id >= PAIR_RECORD) return 1;
    part = id % NUM_PARTS;
    if (part < NUM_ECHO_PARTS) return part < (slow ? (echo_parts + 1) / 2 : echo_parts);
    return !slow || (part - NUM_ECHO_PARTS) % 2 == 0;
  endfunction

  task automatic write_row(abt_env env, int row, row_t value);
    for (int w = 0; w < 6; w++) env.write(snap_addr(row, w), value[32*w+:32]);
    env.write(snap_addr(row, 6), 32'(value[203:192]));
  endtask

  // A complete set of zero taps, unit FFE main tap, for the echo partitions in use,
  // validated by the mark write. The header row goes last, mark word last.
  task automatic write_snapshot(abt_env env, bit slow, int epoch);
    row_t        rows    [$];
    row_t        header;
    logic [47:0] side;
    logic [15:0] crc;
    int          records;
    if (!crc_self_check()) fail("bench CRC does not give the CRC-16/CCITT-FALSE check value");
    records = 0;
    for (int id = 0; id < NUM_RECORDS; id++) begin
      if (!record_active(slow, id)) continue;
      records++;
      rows.delete();
      for (int r = 0; r < 4; r++) rows.push_back('0);
      if (id >= PAIR_RECORD) begin
        rows[0][16*4+:16] = 16'h4000;
        rows[3][11:0] = 12'h200;
      end
      side = {6'(id), 5'd0, 5'd0, 16'(epoch), 16'h0000};
      for (int r = 0; r < 4; r++) rows[r][203:192] = side[47-12*r-:12];
      crc = crc_rows(rows);
      rows[2][195:192] = crc[15:12];
      rows[3][203:192] = crc[11:0];
      for (int r = 0; r < 4; r++) write_row(env, 4 * id + r, rows[r]);
    end
    header = '0;
    header[31:16] = 16'(epoch);
    header[57:52] = 6'(records);
    header[61:58] = 4'(echo_parts);
    header[63] = slow;
    header[79:64] = SNAP_MARK;
    rows.delete();
    rows.push_back(header);
    header[15:0] = crc_rows(rows);
    for (int w = 0; w < 7; w++)
      if (w != 2)
        env.write(snap_addr(HEADER_ROW, w), w == 6 ? 32'(header[203:192]) : header[32*w+:32]);
    env.write(snap_addr(HEADER_ROW, 2), header[95:64]);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                    "STATUS.SNAP_VALID after a set was written");
    note($sformatf("snapshot of %0d records written through the window, epoch %0d", records, epoch
         ));
  endtask

  // A capture, and where it fails, a set written through the window so that
  // the rest of the test still runs. The capture failure stays counted. With
  // the register defaults the test stops instead, because a written set of
  // zero taps would fail every post-restore check.
  task automatic capture_or_write(input abt_env env, input bit slow, output bit ok,
                                  output int epoch);
    capture(env, slow, ok, epoch);
    if (ok || defaults) return;
    epoch = rand_range(16'hFFFF);
    write_snapshot(env, slow, epoch);
    ok = 1;
  endtask

  // Capture on command, waiting for its interrupt.
  task automatic capture(input abt_env env, input bit slow, output bit ok, output int epoch);
    logic   [31:0] value;
    longint        limit;
    bit            valid;
    longint        start;
    env.write(REG_IRQ_STATUS, irq_bit(IRQ_CAPTURE_DONE));
    env.command(CMD_CAPTURE);
    start = env.cycles;
    limit = env.cycles + 120 * block_cycles;
    ok = 0;
    while (env.cycles < limit && !ok) begin
      env.symbols(BLOCK_LEN);
      env.read(REG_IRQ_STATUS, value);
      ok = value[IRQ_CAPTURE_DONE];
    end
    if (!ok) begin
      fail("capture command gave no CAPTURE_DONE in 120 blocks");
      report_mse(env, "at the capture timeout");
      report_state(env);
      return;
    end
    read_header(env, slow, valid, epoch);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                    "STATUS.SNAP_VALID after a capture");
    if (!valid) begin
      fail("snapshot header has no mark after a capture");
      report_records(env);
    end
    ok = valid;
    note($sformatf("snapshot captured at epoch %0d, done seen %0d cycles after the command",
                   epoch, env.cycles - start));
  endtask

  // LINK BRING-UP
  // Without +defaults the MSE thresholds and capture margin are opened so that
  // the link reaches DATA and captures on the control path alone. Those runs
  // check control and ordering, not signal quality. With +defaults only the
  // rate and the interrupt enables are written.
  task automatic fast_settings(abt_env env, bit slow, logic [15:0] restore_margin);
    reg_desc_t        regs  [$];
    logic      [31:0] value;
    if (defaults) begin
      env.write(REG_MODE, mode_word() | 32'(slow));
      env.write(REG_IRQ_ENABLE, IRQ_ALL);
      return;
    end
    rw_registers(regs);
    foreach (regs[i]) begin
      value = regs[i].reset;
      case (regs[i].addr)
        REG_MODE: value = mode_word() | 32'(slow);
        REG_CAPTURE: value[16] = 1'b0;
        REG_LIMIT: if (!full_training) value[23:16] = 8'd8;
        REG_MSE_THRESH: value = {16'hFFFF, full_training ? value[15:0] : 16'hFFFF};
        REG_MSE_MARGIN: value = {restore_margin, 16'hFFFF};
        REG_IRQ_ENABLE: value = IRQ_ALL;
        default: begin
          if (regs[i].addr < REG_GEAR || regs[i].addr >= REG_GEAR + 16'(4 * NUM_GEARS)) continue;
          if (!full_training) value[31:16] = 16'h0101;
          // Control runs leave EQ unconverged, and the FFE goes on converging in EXCHANGE at
          // its tracking step. A step of 2^-15, an earlier reset value, left one pair of
          // top_retrain_sweep_5g_s2 with three wrong PAM2 decisions in the window that finds
          // the lag, so these runs keep 2^-13 there. The reset step of 2^-14 was not tried.
          if (!full_training && regs[i].addr == REG_GEAR + 16'h08) value[14:10] = 5'd13;
        end
      endcase
      env.write(regs[i].addr, value);
    end
  endtask

  task automatic report_mse(abt_env env, string where);
    logic [31:0] mse[NUM_PAIRS];
    logic [31:0] long_term[NUM_PAIRS];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read(REG_PAIR + 16'(16 * p), mse[p]);
      env.read(REG_PAIR + 16'(16 * p + 4), long_term[p]);
    end
    note($sformatf(
         "MSE %s: %04h %04h %04h %04h, long-term %04h %04h %04h %04h",
         where,
         mse[0][15:0],
         mse[1][15:0],
         mse[2][15:0],
         mse[3][15:0],
         long_term[0][15:0],
         long_term[1][15:0],
         long_term[2][15:0],
         long_term[3][15:0]
         ));
  endtask

  function automatic void quiet_partner(abt_env env);
    env.partner.mode = PARTNER_SILENT;
    env.partner.data_from = -1;
    env.source.switch_at = -1;
    env.source.stop_at = -1;
    env.sink.announce_at = -1;
  endfunction

  // Full training of a master from IDLE or LISTEN to DATA.
  task automatic train(input abt_env env, output bit ok);
    longint        budget;
    logic   [31:0] value;
    int            dfe    [NUM_PAIRS][THP_TAPS];
    int            taps   [NUM_PAIRS][THP_TAPS];
    int            again  [NUM_PAIRS][THP_TAPS];
    int            changed;
    budget = (full_training ? 4100 : 200) * block_cycles;
    quiet_partner(env);

    // our precoder takes the post-cursors of the cable in use, deskew starts at zero
    for (int p = 0; p < NUM_PAIRS; p++) env.channel.post_cursors(p, taps[p]);
    env.write_shadow(taps);
    env.tx_check.taps = taps;
    env.write(REG_DESKEW, '0);
    env.sink.common_lag = -1;
    if (env.line_vif.link_state == ST_IDLE) env.command(CMD_START);
    else if (env.line_vif.link_state == ST_LISTEN) env.command(CMD_PROCEED);
    else begin
      fail($sformatf("training asked for in state %0d", env.line_vif.link_state));
      ok = 0;
      return;
    end
    wait_in(env, ST_AGC, 8 * block_cycles, ok);
    if (!ok) return;
    env.symbols(400);
    if (!env.tx_check.aligned && !env.tx_check.align())
      fail("TX path: DAC codes do not follow the bypassed PCS symbols");

    // own cancellers with the partner silent, then the partner trains
    wait_in(env, ST_SILENT, budget, ok);
    if (!ok) return;
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(16 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    wait_in(env, ST_TIMING, 8 * block_cycles, ok);
    if (ok) wait_training(env, ST_EXCHANGE, 2 * budget, ok);
    if (!ok) return;

    // exchange: our taps are already in the shadow, the partner takes the exported DFE
    env.read_dfe(dfe);
    env.partner.taps = dfe;
    env.command(CMD_THP_COMMIT);
    schedule_precoding(env, ok);
    if (!ok) return;

    // the DFE stops adapting on entry to EXCHANGE, so the exported set stays put
    env.read_dfe(again);
    changed = 0;
    foreach (dfe[p, k]) begin
      if (again[p][k] != dfe[p][k]) begin
        changed++;
        if (changed <= 4) begin
          note($sformatf(
               "DFE tap %0d of pair %0d read %0d on entry to EXCHANGE and %0d later",
               k,
               p,
               dfe[p][k],
               again[p][k]
               ));
        end
      end
    end
    check(changed == 0, $sformatf("%0d exported DFE taps changed during EXCHANGE", changed));
    wait_in(env, ST_DATA, (4096 + 32 * BLOCK_LEN) * block_cycles / BLOCK_LEN, ok);
    if (!ok) begin
      env.status(value);
      note($sformatf(
           "EXCHANGE not left: STATUS 0x%08h, %0d RX strobes since the announcement",
           value,
           env.sink.count - env.sink.announce_at
           ));
    end
  endtask

  // Partner precoding placed as the interface asks. The pairs are deskewed to
  // their common lag first, and the announcement leaves PRECODE_LEAD strobes
  // before the first precoded symbol reaches the PCS, so every pair's slicer
  // switches on that symbol.
  task automatic schedule_precoding(input abt_env env, output bit ok);
    int            lags          [NUM_PAIRS];
    int            deskewed      [NUM_PAIRS];
    int            max_lag;
    logic   [31:0] deskew;
    longint        first_precoded;
    ok = env.sink.align(256, 2047, lags);
    if (!ok) return;
    max_lag = 0;
    foreach (lags[p]) if (lags[p] > max_lag) max_lag = lags[p];
    deskew = '0;
    foreach (lags[p]) begin
      if (max_lag - lags[p] > 31) begin
        fail($sformatf("pair %0d lags %0d symbols behind the last pair", p, max_lag - lags[p]));
        ok = 0;
        return;
      end
      deskew[8*p+:5] = 5'(max_lag - lags[p]);
    end
    env.write(REG_DESKEW, deskew);
    env.symbols(512);
    ok = env.sink.align(256, 2047, deskewed);
    if (!ok) return;
    foreach (deskewed[p]) begin
      if (deskewed[p] != max_lag) begin
        fail($sformatf("pair %0d lags %0d after deskew, expected %0d", p, deskewed[p], max_lag));
        ok = 0;
      end
    end
    if (!ok) return;

    env.source.switch_at = env.source.count + 64;
    first_precoded = env.partner.count + 1024;
    if (first_precoded + max_lag - PRECODE_LEAD < env.sink.count + 64) begin
      first_precoded = env.sink.count + 64 + PRECODE_LEAD - max_lag;
    end
    env.partner.data_from = first_precoded;
    env.sink.common_lag = max_lag;
    env.sink.announce_at = first_precoded + max_lag - PRECODE_LEAD;
    note($sformatf(
         "RX lag %0d symbols, DESKEW 0x%08h, partner precodes from its symbol %0d, announced on RX strobe %0d",
         max_lag,
         deskew,
         first_precoded,
         env.sink.announce_at
         ));
  endtask

  task automatic setup(input abt_env env, input string channel, input bit slow,
                       input logic [15:0] restore_margin, output bit ok);
    block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    ok = env.use_channel(channel, rate_name(slow));
    if (!ok) return;
    if (defaults) watchdog_limit = longint'(arg_int("watchdog", 20_000_000));
    env.start();
    env.reset_both();
    if (model_dump) open_dump(env);
    fast_settings(env, slow, restore_margin);
    clear_record_ids(env);
    train(env, ok);
    if (ok && defaults) settle(env, ok);
  endtask

  // Drives pcs_retrain_i for one cycle at a random block phase.
  function automatic longint retrain_soon(abt_env env);
    env.retrain_cycle = env.cycles + 8 + longint'(rand_range(block_cycles - 1));
    return env.retrain_cycle;
  endfunction

  // SIGNAL QUALITY ON A TRAINED LINK
  typedef struct {
    longint symbols[NUM_PAIRS];
    longint errors[NUM_PAIRS];
    real    mse[NUM_PAIRS];  // squared levels, the unit of PAIR_MSE
  } window_t;

  // Symbol errors and slicer error power on the RX strobes first to last - 1,
  // taken from the sink's log and compared with the partner's PAM16 symbols.
  function automatic window_t rx_window(abt_env env, longint first, longint last);
    window_t w;
    real     power[NUM_PAIRS];
    longint  sent;
    int      slot;
    int      got;
    real     error;
    foreach (power[p]) begin
      power[p] = 0.0;
      w.symbols[p] = 0;
      w.errors[p] = 0;
      w.mse[p] = -1.0;
    end
    if (env.sink.common_lag < 0 || first < env.sink.count - SYMBOL_LOG / 2 || last > env.sink.count)
    begin
      fail($sformatf(
           "RX strobes %0d to %0d are not in the log (strobe %0d, common lag %0d)",
           first,
           last,
           env.sink.count,
           env.sink.common_lag
           ));
      return w;
    end
    for (longint i = first; i < last; i++) begin
      slot = int'(i % SYMBOL_LOG);
      sent = i - env.sink.common_lag;
      if (!env.sink.valid_log[slot] || env.partner.kind_of(sent) != PARTNER_DATA) continue;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        got = int'(env.sink.code_log[p][slot]);
        w.symbols[p]++;
        if (got != env.partner.code_of(p, sent)) w.errors[p]++;
        error = real'(env.sink.soft_log[p][slot]) / 128.0 - real'(level_of(got));
        power[p] += error * error;
      end
    end
    foreach (power[p]) begin
      if (w.symbols[p] < (last - first) / 2) begin
        fail($sformatf(
             "pair %0d: %0d valid data symbols on %0d RX strobes", p, w.symbols[p], last - first));
      end
      if (w.symbols[p] > 0) w.mse[p] = power[p] / real'(w.symbols[p]);
    end
    return w;
  endfunction

  // PAIR_MSE of every pair read every 128 symbols over the next span symbols,
  // and the slicer figures of the RX strobes of the same span.
  task automatic measure_mse(input abt_env env, input longint span, output real mse[NUM_PAIRS],
                             output window_t rx);
    longint        first_strobe;
    longint        next;
    longint        stop;
    int            samples;
    logic   [31:0] value;
    foreach (mse[p]) mse[p] = 0.0;
    first_strobe = env.sink.count;
    next = env.frontend.count;
    stop = env.frontend.count + span;
    samples = 0;
    while (env.frontend.count < stop) begin
      if (env.frontend.count >= next) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          env.read(REG_PAIR + 16'(16 * p), value);
          mse[p] += real'(value[15:0]) / 65536.0;
        end
        samples++;
        next += 128;
      end else begin
        @(negedge env.line_vif.clk);
      end
    end
    foreach (mse[p]) mse[p] /= real'(samples);
    rx = rx_window(env, first_strobe, env.sink.count);
  endtask

  // DATA on a freshly trained link, until the long-term MSE has settled. The
  // MSE and the freeze bits are logged on the way, and the link must stay up.
  task automatic settle(input abt_env env, output bit ok);
    logic    [31:0] value;
    window_t        rx;
    longint         first;
    ok = 1;
    for (int step = 0; step < SETTLE_BLOCKS / 50; step++) begin
      first = env.sink.count;
      env.symbols(50 * BLOCK_LEN);
      env.status(value);
      report_mse(env, $sformatf("%0d blocks into DATA, FREEZE 0x%h", 50 * (step + 1), value[23:20]));

      // a pair that no longer follows the partner errs on half its symbols or more
      rx = rx_window(env, first, env.sink.count);
      if (rx.errors[0] + rx.errors[1] + rx.errors[2] + rx.errors[3] != 0) begin
        note($sformatf("symbol errors %s in %s symbols, slicer MSE %0.1f %0.1f %0.1f %0.1f dB",
                       pair_counts(rx.errors), pair_counts(rx.symbols), db10(rx.mse[0]),
                       db10(rx.mse[1]), db10(rx.mse[2]), db10(rx.mse[3])));
      end
      foreach (rx.errors[p]) begin
        if (rx.errors[p] > rx.symbols[p] / 4) begin
          fail($sformatf(
               "pair %0d stopped following the partner %0d blocks into DATA: %0d of %0d symbols wrong",
               p,
               50 * (step + 1),
               rx.errors[p],
               rx.symbols[p]
               ));
          ok = 0;
        end
      end
      if (value[3:0] != ST_DATA) begin
        fail($sformatf("trained link left DATA for state %0d while settling", value[3:0]));
        report_state(env);
        ok = 0;
        return;
      end
    end
  endtask

  function automatic string pair_counts(longint counts[NUM_PAIRS]);
    return $sformatf("%0d %0d %0d %0d", counts[0], counts[1], counts[2], counts[3]);
  endfunction

  // A window of PAM16 symbols in DATA without a symbol error.
  task automatic clean_window(input abt_env env, input string where);
    window_t rx;
    longint  first;
    longint  errors;
    first = env.sink.count;
    env.symbols(CLEAN_SYMBOLS);
    rx = rx_window(env, first, env.sink.count);
    errors = 0;
    foreach (rx.errors[p]) errors += rx.errors[p];
    note($sformatf(
         "%s: symbol errors %s in %s symbols, slicer MSE %0.1f %0.1f %0.1f %0.1f dB",
         where,
         pair_counts(rx.errors),
         pair_counts(rx.symbols),
         db10(rx.mse[0]),
         db10(rx.mse[1]),
         db10(rx.mse[2]),
         db10(rx.mse[3])
         ));
    check(errors == 0, $sformatf("%s: %0d symbol errors", where, errors));
  endtask

  // After a restore: the post-restore check passes within its window, the
  // link stays in DATA, and the symbols after that window are error-free.
  task automatic check_recovered(input abt_env env, input longint entry, input string where);
    logic [31:0] window;
    env.read(REG_RESTORE, window);
    while (env.cycles < entry + (longint'(window[15:0]) + 2) * block_cycles) begin
      @(negedge env.line_vif.clk);
    end
    irq_expect(env, '0, irq_bit(IRQ_MSE_CHECK_FAIL) | irq_bit(IRQ_FALLBACK) | irq_bit(
               IRQ_RESTORE_REFUSED), {where, ", post-restore check"});
    if (env.line_vif.link_state != ST_DATA) begin
      fail($sformatf("%s: link in state %0d after the restore window", where,
                     env.line_vif.link_state));
      return;
    end
    clean_window(env, {where, ", after the restore window"});
  endtask

  // MODEL OF THE SAME ALGORITHM
  // The dump and the settings file are those of the link tests, from the first
  // block out of IDLE to the end of the SNR window.
  task automatic open_dump(abt_env env);
    string dump;
    void'($system({"mkdir -p ", env.out_dir}));
    dump = {env.out_dir, "/link_dump.txt"};
    env.frontend.dump_fd = $fopen(dump, "w");
    if (env.frontend.dump_fd == 0) begin
      fail({"cannot write ", dump});
      return;
    end
    $fwrite(env.frontend.dump_fd, "# state adc0..3 dac0..3 soft0..3 code0..3 cursor0..3\n");
    env.frontend.dump_armed = 1;
  endtask

  // Replays the dump from the block's state at the capture and compares each
  // pair's slicer SNR over the window of the dump lines given.
  task automatic compare_model(input abt_env env, input string channel, input bit slow,
                               input int dfe[NUM_PAIRS][THP_TAPS],
                               input abt_top_tests_pkg::model_state_t entry,
                               input longint snr_lines[2], input real rtl_snr[NUM_PAIRS]);
    abt_top_tests_pkg::link_config_t        cfg;
    logic                            [31:0] gears     [NUM_GEARS];
    logic                            [31:0] agc_target;
    logic                            [31:0] limit;
    real                                    model_snr [        $];
    real                                    formats_snr [      $];
    string                                  report;
    cfg.rate = rate_name(slow);
    cfg.channel = channel;
    cfg.slave = 0;
    for (int g = 0; g < NUM_GEARS; g++) env.read(REG_GEAR + 16'(4 * g), gears[g]);
    env.read(REG_AGC, agc_target);
    env.read(REG_LIMIT, limit);
    abt_top_tests_pkg::write_meta(env, cfg, gears, agc_target[11:0], limit[23:16], dfe, entry,
                                  snr_lines);
    report = env.run_model({env.out_dir, "/link_dump.txt"}, {env.out_dir, "/link_meta.json"});
    if (!abt_top_tests_pkg::read_model_columns(report, model_snr, formats_snr)) return;
    $display("slicer SNR before the request, checked on the %s column",
             abt_top_tests_pkg::checked_column(channel));
    $display("  block / double-precision model / formats model / difference:");
    foreach (rtl_snr[p]) begin
      $display("  pair %0d  %6.2f / %6.2f / %6.2f / %5.2f dB", p, rtl_snr[p], model_snr[p],
               formats_snr[p],
               rtl_snr[p] - abt_top_tests_pkg::checked_model(channel, model_snr[p], formats_snr[p]));
      abt_top_tests_pkg::check_model_pair(channel, " before the request", p, rtl_snr[p],
                                          model_snr[p], formats_snr[p]);
    end
  endtask

  // FAST RETRAIN OF A TRAINED LINK
  // The link trains with the register defaults and captures on command, and
  // pcs_retrain_i then restores it on the unchanged channel. The MSE before
  // is taken over the 4,096 symbols ahead of the request, and after over the
  // last 1,024 of the 4,096 symbols from the first DATA cycle.
  task automatic retrain_trained(abt_env env);
    string       channel;
    bit          slow;
    bit          ok;
    int          epoch;
    int          cycles_per_symbol;
    int unsigned restores;
    int unsigned datas;
    longint      request;
    longint      latency;
    longint      valid_at;
    longint      valid_latency;
    longint      entry;
    real         reg_earlier[NUM_PAIRS];
    real         reg_before [NUM_PAIRS];
    real         reg_after  [NUM_PAIRS];
    real         reg_change [NUM_PAIRS];
    real         rx_change  [NUM_PAIRS];
    window_t     rx_earlier;
    window_t     rx_before;
    window_t     rx_after;
    window_t     rx_entry;
    longint      entry_strobe;
    logic [31:0] gain;
    abt_top_tests_pkg::model_state_t model_entry;
    int          dfe        [NUM_PAIRS][THP_TAPS];
    longint      snr_lines  [2];
    real         rtl_snr    [NUM_PAIRS];
    bit          valid;
    defaults = 1;
    full_training = 1;
    model_dump = 1;
    channel = link_channel();
    slow = link_slow();
    setup(env, channel, slow, 16'hFFFF, ok);
    model_dump = 0;
    if (!ok) begin
      abt_top_tests_pkg::finish_dump(env, env.frontend.dump_fd);
      return;
    end
    cycles_per_symbol = block_cycles / BLOCK_LEN;

    // capture with the state that the model starts from
    abt_top_tests_pkg::capture_state(env, model_entry, ok);
    if (ok) begin
      read_header(env, slow, valid, epoch);
      check(valid, "snapshot header has no mark after a capture");
      env.read_dfe(dfe);
    end else begin
      abt_top_tests_pkg::finish_dump(env, env.frontend.dump_fd);
      return;
    end
    env.symbols(16 * BLOCK_LEN);

    // two windows before the event, the earlier one only to show the drift without it
    measure_mse(env, RECOVERY_SYMBOLS, reg_earlier, rx_earlier);
    snr_lines[0] = abt_top_tests_pkg::dump_line(env);
    measure_mse(env, RECOVERY_SYMBOLS, reg_before, rx_before);
    snr_lines[1] = abt_top_tests_pkg::dump_line(env);
    abt_top_tests_pkg::finish_dump(env, env.frontend.dump_fd);

    // request at a random block phase
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = retrain_soon(env);
    wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    entry = env.state_since;
    latency = entry - request;
    entry_strobe = env.sink.count;
    wait_valid(env, 8 * block_cycles, valid_at);
    valid_latency = valid_at - request;
    while (env.cycles < entry + (RECOVERY_SYMBOLS - 1024) * cycles_per_symbol) begin
      @(negedge env.line_vif.clk);
    end
    rx_entry = rx_window(env, entry_strobe, env.sink.count);
    measure_mse(env, 1024, reg_after, rx_after);
    irq_expect(env, irq_bit(IRQ_RESTORE_DONE), irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK),
               "fast retrain");

    $display("RESULTS of retrain_trained (make test), %s at %s with the register defaults",
             channel, rate_name(slow));
    $display("request to DATA: %0d cycles%s", latency, slow ? "" : $sformatf(
             ", limit %0d", RESTORE_LIMIT));
    $display("request to pcs_rx_valid_o: %0d cycles%s", valid_latency, slow ? $sformatf(
             ", limit %0d", RESTORE_LIMIT_2G5) : "");
    $display("MSE in dB over 4,096 symbols ahead of the 4,096 before the request (earlier), over those");
    $display("4,096 (before), and over symbols 3,072 to 4,095 after the first DATA cycle (after)");
    $display(
        "pair  PAIR_MSE earlier  before  after  change  slicer MSE earlier  before  after  change  errors before  after");
    foreach (reg_before[p]) begin
      reg_change[p] = db10(reg_after[p]) - db10(reg_before[p]);
      rx_change[p]  = db10(rx_after.mse[p]) - db10(rx_before.mse[p]);
      $display("%4d  %16.2f  %6.2f  %5.2f  %6.2f  %17.2f  %6.2f  %5.2f  %6.2f  %13d  %5d", p,
               db10(reg_earlier[p]), db10(reg_before[p]), db10(reg_after[p]), reg_change[p],
               db10(rx_earlier.mse[p]), db10(rx_before.mse[p]), db10(rx_after.mse[p]),
               rx_change[p], rx_before.errors[p], rx_after.errors[p]);
    end
    $display("symbol errors on the RX strobes from the first DATA cycle to the window after: %s in %s",
             pair_counts(rx_entry.errors), pair_counts(rx_entry.symbols));
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read(REG_PAIR + 16'(16 * p + 12), gain);
      $display("pair %0d AGC gain 0x%03h", p, gain[11:0]);
    end
    if (!slow) begin
      check(latency <= RESTORE_LIMIT, $sformatf(
            "fast retrain took %0d cycles to DATA, limit %0d", latency, RESTORE_LIMIT));
    end else begin
      check(valid_at >= 0 && valid_latency <= RESTORE_LIMIT_2G5, $sformatf(
            "fast retrain took %0d cycles to pcs_rx_valid_o, limit %0d", valid_latency,
            RESTORE_LIMIT_2G5));
    end
    foreach (reg_change[p]) begin
      check(reg_change[p] <= RECOVERY_DB, $sformatf(
            "pair %0d: PAIR_MSE %0.2f dB above its value before the retrain after %0d symbols",
            p,
            reg_change[p],
            RECOVERY_SYMBOLS
            ));
      check(rx_change[p] <= RECOVERY_DB, $sformatf(
            "pair %0d: slicer MSE %0.2f dB above its value before the retrain after %0d symbols",
            p,
            rx_change[p],
            RECOVERY_SYMBOLS
            ));
    end
    foreach (rx_entry.errors[p]) begin
      check(rx_entry.errors[p] == 0 && rx_after.errors[p] == 0, $sformatf(
            "pair %0d: %0d symbol errors in the %0d symbols after the restore",
            p,
            rx_entry.errors[p] + rx_after.errors[p],
            RECOVERY_SYMBOLS
            ));
    end
    check_recovered(env, entry, "fast retrain");

    // the block's DATA before the request against the model
    foreach (rtl_snr[p]) rtl_snr[p] = db10(85.0 / rx_before.mse[p]);
    compare_model(env, channel, slow, dfe, model_entry, snr_lines, rtl_snr);
  endtask

  // MSE JUMP IN DATA
  // One pair's ADC is held at mid-scale, which is not a rail, so its MSE jumps
  // without a clip. A short hold freezes that pair alone for the hold time,
  // and one past the freeze limit raises a retrain that restores the link.
  task automatic mse_jump(abt_env env);
    localparam int SHORT_BLOCKS = 2;
    string              channel;
    bit                 slow;
    bit                 ok;
    int                 epoch;
    int                 pair;
    int                 hold_blocks;
    int                 limit_blocks;
    logic        [31:0] freeze;
    logic        [ 3:0] others;
    longint             first;
    longint             last;
    longint             left;
    longint             frozen_first;
    longint             frozen_last;
    int                 others_frozen;
    int unsigned        restores;
    int unsigned        datas;
    poll_t              polls        [$];
    defaults = 1;
    full_training = 1;
    channel = link_channel();
    slow = link_slow();
    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.read(REG_FREEZE, freeze);
    hold_blocks  = int'(freeze[7:0]);
    limit_blocks = int'(freeze[31:16]);
    env.symbols(16 * BLOCK_LEN);
    pair = rand_range(NUM_PAIRS - 1);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];

    // short jump: the pair freezes alone, for at least the hold time after it
    freeze_monitor_start();
    env.frontend.override_value[pair] = 0;
    env.frontend.override_on[pair] = 1'b1;
    first = env.cycles;
    while (env.cycles < first + SHORT_BLOCKS * block_cycles) poll_status(env, polls);
    env.frontend.override_on[pair] = 1'b0;
    last = env.cycles;
    while (env.cycles < last + (hold_blocks + 12) * block_cycles) poll_status(env, polls);
    frozen_first = -1;
    frozen_last = -1;
    others_frozen = 0;
    foreach (polls[i]) begin
      others = polls[i].status[23:20] & ~(4'h1 << pair);
      if (others != '0) begin
        others_frozen++;
        if (others_frozen == 1)
          note($sformatf("STATUS.FREEZE 0x%h in cycle %0d", polls[i].status[23:20], polls[i].start));
      end
      if (polls[i].status[3:0] != ST_DATA)
        fail($sformatf("state %0d during a short MSE jump", polls[i].status[3:0]));
      if (polls[i].status[20+pair]) begin
        if (frozen_first < 0) frozen_first = polls[i].start;
        frozen_last = polls[i].start;
      end
    end
    note($sformatf(
         "pair %0d held at mid-scale from cycle %0d to %0d, frozen from %0d to %0d",
         pair,
         first,
         last,
         frozen_first,
         frozen_last
         ));
    freeze_monitor.on = 1'b0;
    $display("RESULTS of mse_jump (make test), %s at %s: pair %0d frozen %0d to %0d cycles after a %0d-block jump, hold %0d blocks",
             channel, rate_name(slow), pair, frozen_first - first, frozen_last - first,
             SHORT_BLOCKS, hold_blocks);
    report_jump_levels();
    check(10.0 * $log10(freeze_monitor.ratio_max[pair]) >= JUMP_MARGIN_DB, $sformatf(
          "pair %0d: highest block MSE only %0.2f dB over its jump level, %0.1f dB needed", pair,
          10.0 * $log10(freeze_monitor.ratio_max[pair]), JUMP_MARGIN_DB));
    check(others_frozen == 0, $sformatf(
          "other pairs frozen in %0d of %0d STATUS reads with only pair %0d disturbed",
          others_frozen,
          polls.size(),
          pair
          ));
    if (frozen_first < 0) begin
      fail($sformatf("pair %0d never frozen by an MSE jump", pair));
    end else begin
      check(frozen_last >= last + (hold_blocks - 1) * block_cycles, $sformatf(
            "pair %0d thawed %0d cycles after the jump ended, hold %0d blocks",
            pair,
            frozen_last - last,
            hold_blocks
            ));
      check(!polls[polls.size()-1].status[20+pair], $sformatf(
            "pair %0d still frozen %0d blocks after the jump ended", pair, hold_blocks + 12));
    end
    irq_expect(env, '0, irq_bit(IRQ_CLIP) | irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK) |
               irq_bit(IRQ_RESTORE_DONE), "short MSE jump");
    check(env.entries[ST_RESTORE] == restores && env.entries[ST_DATA] == datas,
          "the link left DATA on a jump shorter than the freeze limit");
    clean_window(env, "after the short MSE jump");

    // long jump: the freeze limit raises a retrain, restored from the snapshot
    irq_clear(env);
    env.frontend.override_on[pair] = 1'b1;
    first = env.cycles;
    while (env.line_vif.link_state == ST_DATA && env.cycles < first + (limit_blocks + 32) * block_cycles)
    begin
      @(negedge env.line_vif.clk);
    end
    env.frontend.override_on[pair] = 1'b0;
    if (env.line_vif.link_state == ST_DATA) begin
      fail($sformatf("link still in DATA %0d blocks into the jump", limit_blocks + 32));
      return;
    end
    left = env.state_since - first;
    $display("RESULTS of mse_jump (make test): link left DATA for state %0d, %0d cycles into the jump, freeze limit %0d blocks",
             env.line_vif.link_state, left, limit_blocks);
    check(left >= (limit_blocks - 1) * block_cycles && left <= (limit_blocks + 12) * block_cycles,
          $sformatf(
          "link left DATA %0d cycles into the jump, freeze limit %0d blocks", left, limit_blocks));
    check(env.line_vif.link_state == ST_RESTORE, "the freeze limit did not lead to a restore");
    wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    irq_expect(env, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_RESTORE_DONE), irq_bit(
               IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK) | irq_bit(IRQ_CLIP), "long MSE jump");
    check_recovered(env, env.state_since, "restore after the long MSE jump");
  endtask

  // The highest block MSE of every pair against its jump level since the monitor started.
  function automatic void report_jump_levels();
    $display("pair  highest block MSE  jump level  long-term MSE  over the level dB");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("%4d  %17s  %10s  %13s  %17.2f", p,
               $sformatf("0x%04h", freeze_monitor.block_at_max[p]),
               $sformatf("0x%04h", freeze_monitor.level_at_max[p]),
               $sformatf("0x%04h", freeze_monitor.lt_at_max[p]),
               10.0 * $log10(freeze_monitor.ratio_max[p]));
    end
  endfunction

  // MSE JUMP WITH A NOISE STEP
  // One pair's ADC is held at mid-scale for two blocks while the plant noise of that pair
  // steps up by +noise_db for good. With +outcome=thaw its MSE settles under the EQ exit
  // level, the pair must leave the freeze on its own and the link stay in DATA. With
  // +outcome=fallback its MSE stays at or above that level, the pair stays frozen, the
  // freeze limit raises a retrain, and the post-restore check falls back to training.
  task automatic mse_step(abt_env env);
    localparam int SHORT_BLOCKS = 2;
    string              channel;
    string              outcome;
    bit                 slow;
    bit                 ok;
    int                 epoch;
    int                 pair;
    int                 hold_blocks;
    int                 limit_blocks;
    real                noise_db;
    logic        [31:0] freeze;
    logic        [31:0] thresholds;
    logic        [31:0] mse;
    logic        [15:0] eq_exit;
    longint             first;
    longint             last;
    longint             thawed;
    longint             frozen_from;
    longint             left;
    int unsigned        datas;
    int unsigned        restores;
    poll_t              polls        [$];
    defaults = 1;
    full_training = 1;
    channel = link_channel();
    slow = link_slow();
    noise_db = arg_real("noise_db", 6.0);
    outcome = arg_string("outcome", "thaw");
    if (outcome != "thaw" && outcome != "fallback") begin
      fail({"unknown outcome ", outcome});
      return;
    end
    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;
    env.read(REG_FREEZE, freeze);
    env.read(REG_MSE_THRESH, thresholds);
    hold_blocks  = int'(freeze[7:0]);
    limit_blocks = int'(freeze[31:16]);
    eq_exit = thresholds[15:0];
    env.symbols(16 * BLOCK_LEN);
    pair = rand_range(NUM_PAIRS - 1);
    irq_clear(env);
    datas = env.entries[ST_DATA];
    restores = env.entries[ST_RESTORE];

    // the event, and the noise step that outlasts it
    freeze_monitor_start();
    env.frontend.override_value[pair] = 0;
    env.frontend.override_on[pair] = 1'b1;
    env.frontend.noise_gain[pair] = 10.0 ** (noise_db / 20.0);
    first = env.cycles;
    env.clk_cycles(SHORT_BLOCKS * block_cycles);
    env.frontend.override_on[pair] = 1'b0;
    last = env.cycles;
    note($sformatf("pair %0d held at mid-scale from cycle %0d to %0d, its noise %0.1f dB up from %0d",
                   pair, first, last, noise_db, first));

    if (outcome == "thaw") begin
      // thaws within the hold and the settling of the short-term MSE, and stays in DATA
      thawed = -1;
      while (env.cycles < last + (hold_blocks + 24) * block_cycles) begin
        poll_status(env, polls);
        if (thawed < 0 && polls.size() > 1 && !polls[polls.size()-1].status[20+pair] &&
            polls[polls.size()-2].status[20+pair]) begin
          thawed = polls[polls.size()-1].start;
        end
      end
      freeze_monitor.on = 1'b0;
      report_jump_levels();
      check(freeze_monitor.frozen[pair] > 0, $sformatf("pair %0d never frozen", pair));
      check(thawed >= 0 && !polls[polls.size()-1].status[20+pair], $sformatf(
            "pair %0d still frozen %0d blocks after the event", pair, hold_blocks + 24));
      env.read(REG_PAIR + 16'(16 * pair), mse);
      $display("RESULTS of mse_step (make test), %s at %s: pair %0d with %0.1f dB more noise thawed %0d cycles after the event, MSE then 0x%04h (%0.1f dB), EQ exit level 0x%04h",
               channel, rate_name(slow), pair, noise_db, thawed - last, mse[15:0],
               10.0 * $log10((real'(mse[15:0]) + 0.5) / 65536.0), eq_exit);
      check(mse[15:0] < eq_exit, $sformatf(
            "pair %0d: MSE 0x%04h not under the EQ exit level after the step, the test needs a smaller one",
            pair, mse[15:0]));
      // past the freeze limit the link is still in DATA
      while (env.cycles < last + (limit_blocks + 32) * block_cycles) begin
        @(negedge env.line_vif.clk);
        if (env.line_vif.link_state != ST_DATA) break;
      end
      check(env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] == datas, $sformatf(
            "link left DATA after a jump whose MSE settled under the EQ exit level, state %0d",
            env.line_vif.link_state));
      irq_expect(env, '0, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK) | irq_bit(
                 IRQ_RESTORE_DONE), "noise step under the EQ exit level");
      env.read(REG_STATUS, freeze);
      check(freeze[20+pair] == 1'b0, $sformatf("pair %0d frozen again at the end", pair));
    end else begin
      // frozen while its MSE stays high, then the freeze limit, the restore and the fallback
      while (env.line_vif.link_state == ST_DATA &&
             env.cycles < first + (limit_blocks + 32) * block_cycles) begin
        poll_status(env, polls);
        if (polls.size() % 64 == 0) begin
          env.read(REG_PAIR + 16'(16 * pair), mse);
          note($sformatf("pair %0d: MSE 0x%04h, STATUS.FREEZE 0x%h", pair, mse[15:0],
                         polls[polls.size()-1].status[23:20]));
        end
      end
      freeze_monitor.on = 1'b0;
      report_jump_levels();
      if (env.line_vif.link_state == ST_DATA) begin
        fail($sformatf("link still in DATA %0d blocks into the noise step", limit_blocks + 32));
        return;
      end
      left = env.state_since - first;
      frozen_from = -1;
      foreach (polls[i]) begin
        if (polls[i].status[20+pair]) begin
          if (frozen_from < 0) frozen_from = polls[i].start;
        end else if (frozen_from >= 0 && polls[i].stop < env.state_since) begin
          fail($sformatf("pair %0d thawed in cycle %0d with its MSE over the EQ exit level", pair,
                         polls[i].start));
          break;
        end
      end
      check(frozen_from >= 0, $sformatf("pair %0d never frozen", pair));
      $display("RESULTS of mse_step (make test), %s at %s: pair %0d with %0.1f dB more noise kept frozen, link left DATA for state %0d after %0d cycles, freeze limit %0d blocks",
               channel, rate_name(slow), pair, noise_db, env.line_vif.link_state, left,
               limit_blocks);
      check(left >= (limit_blocks - 1) * block_cycles && left <= (limit_blocks + 12) * block_cycles,
            $sformatf("link left DATA %0d cycles into the step, freeze limit %0d blocks", left,
                      limit_blocks));
      check(env.line_vif.link_state == ST_RESTORE, "the freeze limit did not lead to a restore");
      wait_fallback(env, 8 * RESTORE_LIMIT + 256 * block_cycles, ok);
      if (!ok) return;
      check_fallback_state(env);
      irq_expect(env, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_MSE_CHECK_FAIL) | irq_bit(
                 IRQ_FALLBACK), '0, "noise step over the EQ exit level");
      check(env.entries[ST_RESTORE] == restores + 1, "more than one restore before the fallback");
    end
  endtask

  // RATE CHANGE ACROSS A FAST RETRAIN
  task automatic retrain_rate(abt_env env, bit from_slow);
    bit          ok;
    bit          to_slow;
    int          epoch;
    int unsigned restores;
    int unsigned datas;
    int unsigned switches;
    int unsigned agcs;
    int          first_change;
    int          switch_change;
    int          old_block;
    longint      request;
    string       channel;
    watchdog_limit = 3_000_000;
    to_slow = !from_slow;
    channel = link_channel();
    setup(env, channel, from_slow, 16'hFFFF, ok);
    if (!ok) return;
    capture_or_write(env, from_slow, ok, epoch);
    if (!ok) return;
    switches = env.rate_switches;
    first_change = env.change_cycle.size() - 1;

    // the new rate is written in DATA and nothing changes before the request
    env.write(REG_MODE, mode_word() | 32'(to_slow));
    env.symbols(8 * BLOCK_LEN);
    env.read_expect(REG_STATUS, 32'h9 | (32'(from_slow) << 4), 32'h1F,
                    "STATUS after MODE.RATE was written in DATA");
    check(env.rate_switches == switches, "symbol rate changed on the MODE write");
    irq_clear(env);

    // the request samples the new rate, so the stored header does not match
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = retrain_soon(env);
    wait_fallback(env, 40 * block_cycles, ok);
    check(env.entries[ST_RESTORE] == restores + 1,
          "the retrain with a new rate did not go through RESTORE");
    check(env.entries[ST_DATA] == datas, "DATA entered with a snapshot of the other rate");
    irq_expect(env, irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), irq_bit(IRQ_RESTORE_DONE
               ) | irq_bit(IRQ_DATA_UP), "retrain with a new rate");
    if (!ok) return;
    check_fallback_state(env);

    // full training at the new rate, on the cable's response at that rate
    if (!env.swap_channel(channel, rate_name(to_slow))) return;
    env.tx_check.aligned = 0;
    old_block = block_cycles;
    block_cycles = to_slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    agcs = env.entries[ST_AGC];
    train(env, ok);
    if (ok) begin
      env.read_expect(REG_STATUS, 32'h9 | (32'(to_slow) << 4), 32'h1F,
                      "STATUS in DATA at the new rate");
      if (defaults) clean_window(env, "DATA at the new rate");
    end
    if (env.entries[ST_AGC] == agcs) return;
    check(env.tx_slow == to_slow, "pcs_tx_strobe_o does not run at the new rate");

    // one rate switch, on entry to AGC or LISTEN, checked as far as training got
    check(env.rate_switches == switches + 1, $sformatf(
          "%0d symbol rate switches after the request, expected 1", env.rate_switches - switches));
    switch_change = -1;
    for (int i = first_change; i < env.change_cycle.size(); i++) begin
      if ((env.change_state[i] == ST_AGC || env.change_state[i] == ST_LISTEN)
          && env.rate_switch_cycle >= env.change_cycle[i]
          && env.rate_switch_cycle <= env.change_cycle[i] + 3) begin
        switch_change = i;
      end
    end
    if (switch_change < 0) begin
      fail($sformatf(
           "symbol rate switched in cycle %0d, not on entry to AGC or LISTEN", env.rate_switch_cycle
           ));
      return;
    end
    note($sformatf(
         "symbol rate switched on entry to state %0d, %0d cycles after the request",
         env.change_state[switch_change],
         env.change_cycle[switch_change] - request
         ));

    // block length from the state changes on either side of the switch
    for (int i = first_change; i < env.change_cycle.size(); i++) begin
      if (i < switch_change && (env.change_cycle[switch_change] - env.change_cycle[i]) % old_block != 0)
        fail($sformatf("state change in cycle %0d is off the old block grid", env.change_cycle[i]));
      if (i > switch_change && (env.change_cycle[i] - env.change_cycle[switch_change]) % block_cycles != 0)
        fail($sformatf("state change in cycle %0d is off the new block grid", env.change_cycle[i]));
    end
  endtask

  // RETRAIN REQUEST AROUND A CAPTURE BOUNDARY
  // The window refuses every access while a capture runs, so the header is
  // read only once STATUS.SNAP_BUSY is low.
  task automatic wait_store_idle(input abt_env env, input int max_blocks, output bit was_busy);
    logic   [31:0] value;
    longint        limit;
    limit = env.cycles + max_blocks * block_cycles;
    env.status(value);
    was_busy = value[STATUS_SNAP_BUSY];
    while (value[STATUS_SNAP_BUSY] && env.cycles < limit) begin
      env.symbols(BLOCK_LEN);
      env.status(value);
    end
    if (value[STATUS_SNAP_BUSY])
      fail($sformatf("snapshot store still busy after %0d blocks", max_blocks));
  endtask

  task automatic retrain_capture(abt_env env);
    bit          ok;
    bit          valid;
    int          offset;
    int          old_epoch;
    int          new_epoch;
    int          boundary_epoch;
    int          epoch;
    longint      epoch_block;
    longint      command_block;
    longint      boundary;
    longint      request;
    longint      latency;
    longint      valid_at;
    int unsigned restores;
    int unsigned datas;
    bit          after;
    bit          busy;
    bit          slow;
    longint      entry;
    watchdog_limit = 3_000_000;
    offset = arg_int("offset", 0);
    after = offset > 0;
    slow = link_slow();
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    capture_or_write(env, slow, ok, old_epoch);
    if (!ok) return;
    irq_clear(env);

    // with +new_rate the other rate is written first, which the request samples
    if (arg_int("new_rate", 0) != 0) begin
      env.write(REG_MODE, mode_word() | 32'(!slow));
      restores = env.entries[ST_RESTORE];
      datas = env.entries[ST_DATA];
      epoch_here(env, epoch_block, epoch);
      command_in_block(env, CMD_CAPTURE, command_block, ok);
      if (!ok) return;
      boundary = capture_boundary(command_block);
      request = boundary + offset - RETRAIN_PIN_DELAY;
      env.retrain_cycle = request;
      note($sformatf("rate changed, capture boundary in cycle %0d, request in cycle %0d", boundary,
                     request));
      wait_entry(env, ST_RESTORE, restores, request - env.cycles + 3 * block_cycles, ok);
      if (!ok) return;
      latency = env.state_since;
      wait_fallback(env, 4 * block_cycles, ok);
      if (!ok) return;
      $display("RESULTS of retrain_capture with a new rate, offset %0d: %0d cycles in RESTORE",
               offset, env.state_since - latency);
      check(env.state_since - latency == block_cycles, $sformatf(
            "%0d cycles in RESTORE, one block expected", env.state_since - latency));
      check(env.entries[ST_DATA] == datas, "DATA entered after a rate change");
      check_fallback_state(env);
      irq_expect(env, irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), irq_bit(
                 IRQ_RESTORE_DONE) | irq_bit(IRQ_DATA_UP) | irq_bit(IRQ_CAPTURE_DONE),
                 "request with a new rate around a capture boundary");
      wait_store_idle(env, 80, busy);
      if (after) begin
        env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_SNAP_VALID,
                        "STATUS.SNAP_VALID after an aborted capture");
      end else begin
        read_header(env, slow, valid, new_epoch);
        check(valid && new_epoch == old_epoch, "old snapshot not kept after a rate change");
      end
      return;
    end

    // a second capture, with the request placed around its boundary
    if (defaults) begin
      report_mse(env, "before the capture command");
      report_state(env);
    end
    epoch_here(env, epoch_block, epoch);
    command_in_block(env, CMD_CAPTURE, command_block, ok);
    if (!ok) return;
    boundary = capture_boundary(command_block);
    boundary_epoch = epoch_of(boundary, epoch_block, epoch);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = boundary + offset - RETRAIN_PIN_DELAY;
    env.retrain_cycle = request;
    note($sformatf(
         "capture boundary in cycle %0d (epoch %0d), request in cycle %0d",
         boundary,
         boundary_epoch,
         request
         ));
    wait_entry(env, ST_RESTORE, restores, request - env.cycles + 3 * block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 4 * RESTORE_LIMIT, ok);
    if (!ok) return;
    entry = env.state_since;
    latency = entry - request;
    $display("RESULTS of retrain_capture, request at boundary offset %0d: %0d cycles to DATA at %s",
             offset, latency, rate_name(slow));
    if (!slow) begin
      check(latency <= RESTORE_LIMIT, $sformatf(
            "retrain took %0d cycles to DATA, limit %0d", latency, RESTORE_LIMIT));
    end else begin
      wait_valid(env, 8 * block_cycles, valid_at);
      $display("RESULTS of retrain_capture: %0d cycles to pcs_rx_valid_o at 2g5, limit %0d",
               valid_at - request, RESTORE_LIMIT_2G5);
      check(valid_at >= 0 && valid_at - request <= RESTORE_LIMIT_2G5, $sformatf(
            "retrain took %0d cycles to pcs_rx_valid_o, limit %0d", valid_at - request,
            RESTORE_LIMIT_2G5));
    end

    // before or in the boundary cycle the old set is restored, after it the capture completes
    wait_store_idle(env, 80, busy);
    if (!after) check(!busy, "a capture was still running after a request before its boundary");
    read_header(env, slow, valid, new_epoch);
    check(valid, "no valid snapshot after the retrain");
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                    "STATUS.SNAP_VALID after the retrain");
    if (after) begin
      if (!slow)
        check(latency <= SKIP_LIMIT, $sformatf(
            "request after the boundary took %0d cycles, verify and load must be skipped (%0d)",
            latency,
            SKIP_LIMIT
            ));
      check(new_epoch == boundary_epoch, $sformatf(
            "snapshot epoch %0d after the retrain, the capture at epoch %0d should have completed",
            new_epoch,
            boundary_epoch
            ));
      irq_expect(env, irq_bit(IRQ_RESTORE_DONE) | irq_bit(IRQ_CAPTURE_DONE), irq_bit(
                 IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), "request after the boundary");
    end else begin
      check(new_epoch == old_epoch, $sformatf(
            "snapshot epoch %0d after the retrain, the old snapshot (epoch %0d) should be kept",
            new_epoch,
            old_epoch
            ));
      irq_expect(env, irq_bit(IRQ_RESTORE_DONE), irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK
                 ) | irq_bit(IRQ_CAPTURE_DONE), "request before the boundary");

      // the cancelled capture does not come back later
      env.symbols(80 * BLOCK_LEN);
      irq_expect(env, '0, irq_bit(IRQ_CAPTURE_DONE), "80 blocks after the restore");
      read_header(env, slow, valid, new_epoch);
      check(valid && new_epoch == old_epoch, "old snapshot replaced after the restore");
    end
    check(env.line_vif.link_state == ST_DATA, "link left DATA after the retrain");
    if (defaults) check_recovered(env, entry, "retrain around a capture");
  endtask

  // SNAPSHOT CORRUPTED THROUGH APB
  task automatic snap_corrupt(abt_env env);
    bit                 ok;
    int                 epoch;
    int                 record;
    int                 row;
    int                 word;
    int                 bit_index;
    int unsigned        restores;
    int unsigned        datas;
    int unsigned        echoes;
    logic        [31:0] value;
    logic        [31:0] flipped;
    bit                 slow;
    watchdog_limit = 3_000_000;
    slow = link_slow();
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    capture_or_write(env, slow, ok, epoch);
    if (!ok) return;

    // one bit of one record, written back through the window
    do record = rand_range(NUM_RECORDS - 1); while (!record_active(slow, record));
    row = 4 * record + rand_range(3);
    word = rand_range(6);
    bit_index = (word == 6) ? rand_range(11) : rand_range(31);
    env.read(snap_addr(row, word), value);
    flipped = value ^ (32'h1 << bit_index);
    env.write(snap_addr(row, word), flipped);
    env.read_expect(snap_addr(row, word), flipped, '1, "corrupted snapshot word");
    note($sformatf("record %0d, row %0d, word %0d, bit %0d flipped", record, row, word, bit_index));

    // the restore refuses and full training follows
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    void'(retrain_soon(env));
    wait_fallback(env, 40 * block_cycles, ok);
    check(env.entries[ST_RESTORE] == restores + 1, "the retrain did not go through RESTORE");
    check(env.entries[ST_DATA] == datas, "DATA entered with a corrupted snapshot");
    irq_expect(env, irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), irq_bit(IRQ_RESTORE_DONE
               ) | irq_bit(IRQ_DATA_UP), "restore of a corrupted set");
    if (!ok) return;
    check_fallback_state(env);
    echoes = env.entries[ST_ECHO];
    train(env, ok);
    check(env.entries[ST_ECHO] == echoes + 1, "training after the refusal skipped ECHO");
    if (ok && defaults) clean_window(env, "DATA after the refused restore");
  endtask

  // SNAPSHOT WINDOW DURING CAPTURE AND RESTORE
  task automatic busy_accesses(input abt_env env, input int count, input longint deadline,
                               input seq_state_e state, output int done);
    int          row;
    int          word;
    logic [31:0] data;
    done = 0;
    for (int i = 0; i < count; i++) begin
      if (env.cycles + 80 > deadline) return;
      case (rand_range(3))
        // one draw a statement, since simulators may take arguments in any order
        0: begin
          row  = rand_range(255);
          word = rand_range(7);
          env.expect_error(1'b0, snap_addr(row, word));
        end
        1: begin
          word = rand_range(6);
          data = rand32();
          env.expect_error(1'b1, snap_addr(SPARE_ROW, word), data);
        end
        2: env.expect_error(1'b1, snap_addr(HEADER_ROW, 2), '0);
        default: env.expect_error(1'b0, snap_addr(HEADER_ROW, 2));
      endcase
      if (env.line_vif.link_state != state) fail("snapshot window access outlasted the busy state");
      done++;
    end
  endtask

  task automatic snap_window_busy(abt_env env);
    bit                 ok;
    bit                 valid;
    int                 epoch;
    int                 block_epoch;
    int                 done;
    longint             epoch_block;
    longint             command_block;
    longint             boundary;
    longint             quiet_length;
    longint             busy_length;
    longint             finished;
    longint             request;
    longint             latency;
    int unsigned        restores;
    int unsigned        datas;
    logic        [31:0] spare         [7];
    watchdog_limit = 3_000_000;
    setup(env, "short10m", 1'b0, 16'hFFFF, ok);
    if (!ok) return;
    foreach (spare[w]) begin
      spare[w] = (w == 6) ? 32'(rand_range(12'hFFF)) : rand32();
      env.write(snap_addr(SPARE_ROW, w), spare[w]);
    end
    env.write(REG_IRQ_ENABLE, irq_bit(IRQ_CAPTURE_DONE));

    // capture with the window idle, then with the window in use
    for (int pass = 0; pass < 2; pass++) begin
      irq_clear(env);
      epoch_here(env, epoch_block, block_epoch);
      command_in_block(env, CMD_CAPTURE, command_block, ok);
      if (!ok) return;
      boundary = capture_boundary(command_block);
      if (pass == 1) begin
        while (env.cycles < boundary + 4) @(negedge env.line_vif.clk);
        busy_accesses(env, 16, boundary + 40 * block_cycles, ST_DATA, done);
        env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_BUSY, 32'h1 << STATUS_SNAP_BUSY,
                        "STATUS.SNAP_BUSY after the window accesses");
        check(done >= 8, $sformatf("only %0d window accesses during the capture", done));
      end
      finished = -1;
      while (env.cycles < boundary + 120 * block_cycles && finished < 0) begin
        @(negedge env.line_vif.clk);
        if (env.line_vif.irq === 1'b1) finished = env.cycles;
      end
      if (finished < 0) begin
        fail("capture gave no CAPTURE_DONE interrupt");
        return;
      end
      read_header(env, 1'b0, valid, epoch);
      check(valid, "snapshot invalid after the capture");
      check(epoch == epoch_of(boundary, epoch_block, block_epoch), $sformatf(
            "capture stored epoch %0d, its boundary was epoch %0d",
            epoch,
            epoch_of(
                boundary, epoch_block, block_epoch
            )
            ));
      if (pass == 0) quiet_length = finished - boundary;
      else busy_length = finished - boundary;
    end
    $display("RESULTS of snap_window_busy: capture %0d cycles idle, %0d with window accesses",
             quiet_length, busy_length);
    check(busy_length <= quiet_length + 2, "window accesses delayed the capture");
    foreach (spare[w])
      env.read_expect(snap_addr(SPARE_ROW, w), spare[w], '1, "spare row after refused writes");

    // restore with the window in use while the store verifies and loads
    read_header(env, 1'b0, valid, epoch);
    if (!valid) write_snapshot(env, 1'b0, rand_range(16'hFFFF));
    env.write(REG_IRQ_ENABLE, IRQ_ALL);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = retrain_soon(env);
    wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
    if (!ok) return;
    busy_accesses(env, 8, env.state_since + 12 * block_cycles, ST_RESTORE, done);
    check(done >= 4, $sformatf("only %0d window accesses during the restore", done));
    wait_entry(env, ST_DATA, datas, 2 * RESTORE_LIMIT, ok);
    if (!ok) return;
    latency = env.state_since - request;
    $display("RESULTS of snap_window_busy: restore with window accesses, %0d cycles to DATA",
             latency);
    check(latency <= RESTORE_LIMIT, $sformatf(
          "restore with window accesses took %0d cycles, limit %0d", latency, RESTORE_LIMIT));
    irq_expect(env, irq_bit(IRQ_RESTORE_DONE), irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK),
               "restore with window accesses");
    read_header(env, 1'b0, valid, epoch);
    check(valid, "snapshot mark lost through a refused header write");
    foreach (spare[w])
      env.read_expect(snap_addr(SPARE_ROW, w), spare[w], '1, "spare row after the restore");
  endtask

  // ADC CLIPPING IN DATA
  task automatic poll_status(abt_env env, ref poll_t polls[$]);
    poll_t sample;
    sample.start = env.cycles;
    env.status(sample.status);
    sample.stop = env.cycles;
    polls.push_back(sample);
  endtask

  task automatic read_pair_state(input abt_env env, input int pair, output int taps[THP_TAPS],
                                 output logic [31:0] gain);
    logic [31:0] data;
    for (int k = 0; k < THP_TAPS; k++) begin
      env.read(dfe_addr(pair, k), data);
      taps[k] = sext(data, THP_COEF_W);
      if (data !== 32'(taps[k]))
        fail($sformatf("DFE tap %0d of pair %0d not sign-extended", k, pair));
    end
    env.read(REG_PAIR + 16'(16 * pair + 12), gain);
    if (gain[31:AGC_W] != '0) fail($sformatf("AGC gain word of pair %0d is 0x%08h", pair, gain));
  endtask

  task automatic clip_burst(abt_env env);
    localparam int SHORT_BLOCKS = 3;
    int                 hold_blocks;
    int                 limit_blocks;
    bit                 slow;
    logic        [31:0] freeze;
    longint             clean_from;
    int                 jump_blocks;
    window_t            rx;
    bit                 ok;
    int                 epoch;
    int                 pair;
    int                 must_freeze;
    int                 taps_before   [THP_TAPS];
    int                 taps_after    [THP_TAPS];
    logic        [31:0] gain_before;
    logic        [31:0] gain_after;
    logic        [31:0] record        [       6];
    logic        [31:0] gain_register;
    longint             first;
    longint             last;
    longint             left;
    int unsigned        restores;
    int unsigned        datas;
    poll_t              polls         [       $];
    logic        [ 3:0] others;
    watchdog_limit = 3_000_000;
    slow = link_slow();
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    if (!defaults) env.write(REG_FREEZE, {16'd16, 8'h00, 8'd4});
    env.read(REG_FREEZE, freeze);
    // a hold below the rate's minimum holds for the minimum
    hold_blocks  = int'(freeze[7:0]);
    if (hold_blocks < (slow ? 4 : 6)) hold_blocks = slow ? 4 : 6;
    limit_blocks = int'(freeze[31:16]);

    // With the jump check on, the clipped samples reach the slicer after the
    // receive pipeline and the 128-symbol MSE average, and can hold the freeze
    // that much longer.
    jump_blocks  = defaults ? 12 : 0;
    capture_or_write(env, slow, ok, epoch);
    if (!ok) return;
    pair = rand_range(NUM_PAIRS - 1);
    read_pair_state(env, pair, taps_before, gain_before);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];

    // short burst: the pair freezes for the hold time and the link stays up
    env.frontend.override_value[pair] = rand_range(1) ? 2047 : -2048;
    env.frontend.override_on[pair] = 1'b1;
    first = env.cycles;
    while (env.cycles < first + SHORT_BLOCKS * block_cycles) poll_status(env, polls);
    env.frontend.override_on[pair] = 1'b0;
    last = env.cycles;
    clean_from = env.sink.count + 512;
    while (env.cycles < last + (hold_blocks + 3 + jump_blocks) * block_cycles) poll_status(env, polls);
    note($sformatf("pair %0d clipped from cycle %0d to %0d", pair, first, last));
    must_freeze = 0;
    foreach (polls[i]) begin
      others = polls[i].status[23:20] & ~(4'h1 << pair);
      if (others != '0)
        fail($sformatf(
             "STATUS.FREEZE 0x%h with only pair %0d clipping", polls[i].status[23:20], pair));
      if (polls[i].status[3:0] != ST_DATA)
        fail($sformatf("state %0d during a short clip burst", polls[i].status[3:0]));
      if (polls[i].start >= first + 16 && polls[i].stop <= last + (hold_blocks - 1) * block_cycles - 16) begin
        must_freeze++;
        if (!polls[i].status[20+pair]) begin
          fail($sformatf(
               "pair %0d not frozen %0d cycles after its last clip, hold %0d blocks",
               pair,
               polls[i].start - last,
               hold_blocks
               ));
        end
      end
      if (polls[i].start >= last + (hold_blocks + 1 + jump_blocks) * block_cycles + 16
          && polls[i].status[20+pair]) begin
        fail($sformatf(
             "pair %0d still frozen %0d cycles after its last clip, hold %0d blocks",
             pair,
             polls[i].start - last,
             hold_blocks
             ));
      end
    end
    check(must_freeze >= 4, $sformatf("only %0d STATUS reads inside the freeze", must_freeze));
    irq_expect(env, irq_bit(IRQ_CLIP), irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK) | irq_bit(
               IRQ_RESTORE_DONE), "short clip burst");
    check(env.entries[ST_RESTORE] == restores && env.entries[ST_DATA] == datas,
          "the link left DATA on a burst shorter than the freeze limit");
    read_pair_state(env, pair, taps_after, gain_after);
    check(taps_after == taps_before, "DFE taps of the clipped pair moved in DATA");
    check(gain_after == gain_before, "AGC gain of the clipped pair moved in DATA");

    // no symbol error once the clipped samples have left the receive pipeline
    if (defaults) begin
      while (env.sink.count < clean_from + CLEAN_SYMBOLS) @(negedge env.line_vif.clk);
      rx = rx_window(env, clean_from, clean_from + CLEAN_SYMBOLS);
      $display("RESULTS of clip_burst (make test): pair %0d, symbol errors %s in %s symbols from 512 after a %0d-block burst",
               pair, pair_counts(rx.errors), pair_counts(rx.symbols), SHORT_BLOCKS);
      foreach (rx.errors[p])
        check(rx.errors[p] == 0, $sformatf(
              "pair %0d: %0d symbol errors after the short burst", p, rx.errors[p]));
    end

    // long burst: the freeze limit raises a retrain, restored from the snapshot
    irq_clear(env);
    env.frontend.override_on[pair] = 1'b1;
    first = env.cycles;
    while (env.line_vif.link_state == ST_DATA && env.cycles < first + 2 * limit_blocks * block_cycles) begin
      @(negedge env.line_vif.clk);
    end
    env.frontend.override_on[pair] = 1'b0;
    if (env.line_vif.link_state == ST_DATA) begin
      fail($sformatf("link still in DATA after a clip burst of %0d blocks", 2 * limit_blocks));
      return;
    end
    left = env.state_since - first;
    note($sformatf(
         "link left DATA for state %0d, %0d cycles into the burst", env.line_vif.link_state, left));
    check(left >= (limit_blocks - 1) * block_cycles && left <= (limit_blocks + 3) * block_cycles,
          $sformatf(
          "link left DATA %0d cycles into the burst, freeze limit %0d blocks", left, limit_blocks));
    check(env.line_vif.link_state == ST_RESTORE, "the freeze limit did not lead to a restore");
    wait_entry(env, ST_DATA, datas, 4 * RESTORE_LIMIT, ok);
    if (!ok) return;
    irq_expect(env, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_RESTORE_DONE), irq_bit(
               IRQ_RESTORE_REFUSED) | irq_bit(IRQ_FALLBACK), "long clip burst");
    if (defaults) check_recovered(env, env.state_since, "restore after the long burst");
    env.symbols((hold_blocks + 2) * BLOCK_LEN);
    env.read_expect(REG_STATUS, 32'h9, 32'h00F0_000F, "STATUS after the long burst and restore");

    // stored state of the clipped pair after the bursts
    capture(env, slow, ok, epoch);
    if (!ok) return;
    read_pair_state(env, pair, taps_after, gain_after);
    env.read(REG_PAIR + 16'(16 * pair + 12), gain_register);
    for (int r = 2; r < 4; r++) begin
      for (int w = 0; w < 6; w++) env.read(snap_addr(4 * (PAIR_RECORD + pair) + r, w), record[w]);
      if (r == 2)
        check(record[4] == '0 && record[5] == '0, "pair record row 2 bits 191:128 not zero");
      else begin
        check(
            record[1][31:12] == '0 && record[2] == '0 && record[3] == '0 && record[4] == '0
              && record[5] == '0,
            "pair record row 3 bits 191:44 not zero");
        check(record[0][11:0] == gain_register[11:0], $sformatf(
              "stored AGC gain 0x%03h, PAIR_AGC_GAIN 0x%03h", record[0][11:0], gain_register[11:0]
              ));
      end
    end
  endtask

  // CABLE SWAPPED AFTER TRAINING
  // The MSE check needs a trained link, so this test trains with the reset
  // gears and EQ threshold, and captures once the long-term MSE has settled
  // (about three of its 8,192-symbol time constants). With +defaults the
  // link then trains again on the new cable.
  task automatic cable_swap(abt_env env);
    bit            ok;
    bit            slow;
    int            epoch;
    int unsigned   restores;
    int unsigned   datas;
    int unsigned   echoes;
    string         channel;
    string         next_channel;
    logic   [31:0] window;
    watchdog_limit = 8_000_000;
    full_training  = 1;
    channel = link_channel();
    slow = link_slow();
    next_channel = arg_string("swap_to", other_channel(channel));
    setup(env, channel, slow, 16'h0100, ok);
    if (!ok) return;
    if (!defaults) begin
      env.write(REG_RESTORE, 32'd32);
      env.symbols(SETTLE_BLOCKS * BLOCK_LEN);
    end
    capture_or_write(env, slow, ok, epoch);
    if (!ok) return;
    report_mse(env, "at the capture");

    // another cable, then a retrain: the restore loads but its MSE check fails
    if (!env.swap_channel(next_channel, rate_name(slow))) return;
    env.symbols(16 * BLOCK_LEN);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    env.command(CMD_RETRAIN);
    wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    report_mse(env, "after the restore onto the other cable");
    env.read(REG_RESTORE, window);
    wait_fallback(env, (longint'(window[15:0]) + 8) * block_cycles, ok);
    irq_expect(env, irq_bit(IRQ_MSE_CHECK_FAIL) | irq_bit(IRQ_FALLBACK) | irq_bit(IRQ_RESTORE_DONE),
               irq_bit(IRQ_RESTORE_REFUSED), "restore onto another cable");
    if (!ok) return;
    check_fallback_state(env);

    // the new cable trains from an AGC gain of 1.0 (0x200 in u3.9), as a first training does
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read_expect(REG_PAIR + 16'(16 * p + 12), 32'h200, '1,
                      $sformatf("AGC gain of pair %0d after the fallback", p));
    end

    // no second restore without a command
    env.symbols(32 * BLOCK_LEN);
    check(env.entries[ST_RESTORE] == restores + 1, "restore repeated after the failed MSE check");
    check(env.line_vif.link_state == ST_IDLE || env.line_vif.link_state == ST_LISTEN,
          "link left the fallback state without a command");
    if (!defaults) return;

    // full training on the new cable
    echoes = env.entries[ST_ECHO];
    train(env, ok);
    check(env.entries[ST_ECHO] == echoes + 1, "training on the new cable skipped ECHO");
    if (!ok) return;
    env.read_expect(REG_STATUS, 32'h9 | (32'(slow) << 4), 32'h1F, "STATUS in DATA on the new cable");
    $display("RESULTS of cable_swap (make test): %s to %s at %s, MSE check failed, relinked on %s",
             channel, next_channel, rate_name(slow), next_channel);
    clean_window(env, "DATA on the new cable");
  endtask

  // RETRAIN DURING THE POST-RESTORE CHECK
  task automatic restore_recheck(abt_env env);
    bit          ok;
    int          epoch;
    int unsigned restores;
    int unsigned datas;
    watchdog_limit = 3_000_000;
    setup(env, "short10m", 1'b0, 16'h0100, ok);
    if (!ok) return;
    capture_or_write(env, 1'b0, ok, epoch);
    if (!ok) return;
    if (!env.swap_channel("ref100m", "5g")) return;
    env.symbols(16 * BLOCK_LEN);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    void'(retrain_soon(env));
    wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
    if (ok) wait_entry(env, ST_DATA, datas, 4 * RESTORE_LIMIT, ok);
    if (!ok) return;

    // a request in the first block of DATA, before any check, falls back
    env.retrain_cycle = env.cycles + 2;
    wait_fallback(env, 8 * block_cycles, ok);
    check(env.entries[ST_RESTORE] == restores + 1, "a retrain during the MSE check restored again");
    irq_expect(env, irq_bit(IRQ_FALLBACK), irq_bit(IRQ_RESTORE_REFUSED),
               "retrain during the post-restore check");
    if (ok) check_fallback_state(env);
  endtask

  // THP COMMIT RACE
  // A precoded DAC code decodes to its PCS level through 1 + B(z) of the set given.
  function automatic bit precoded_ok(abt_env env, longint n, ref int taps[NUM_PAIRS][THP_TAPS]);
    longint acc;
    longint wrapped;
    longint k;
    int     level;
    k = n - env.tx_check.lag;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      acc = longint'(env.tx_check.dac_log[p][n%SYMBOL_LOG]) * 1024;
      for (int t = 0; t < THP_TAPS; t++) begin
        acc += longint'(taps[p][t]) * env.tx_check.dac_log[p][(n-t-1)%SYMBOL_LOG];
      end
      level   = level_of(env.source.code_log[p][k%SYMBOL_LOG]);
      wrapped = ((acc - 32768 * level) % 1048576 + 1048576 + 524288) % 1048576 - 524288;
      if (wrapped > 512 || wrapped < -512) return 0;
    end
    return 1;
  endfunction

  // PCS index of the swap symbol: every precoded symbol before it decodes with
  // the old set and every one from it with the new set, all four pairs.
  function automatic longint find_swap(abt_env env, longint from,
                                       ref int old_set[NUM_PAIRS][THP_TAPS],
                                       ref int new_set[NUM_PAIRS][THP_TAPS]);
    longint first;
    longint last;
    longint swap;
    longint k;
    int     wrong;
    bit     good;
    first = from + env.tx_check.lag;
    last  = env.tx_check.count - 8;
    swap  = -1;
    for (longint n = first; n <= last && swap < 0; n++) begin
      k = n - env.tx_check.lag;
      if (env.source.flag_log[k%SYMBOL_LOG] && precoded_ok(
              env, n, new_set
          ) && !precoded_ok(
              env, n, old_set
          ))
        swap = n;
    end
    if (swap < 0) begin
      fail($sformatf("no precoded symbol from PCS symbol %0d decodes with the new set only", from));
      return -1;
    end
    wrong = 0;
    for (longint n = first; n <= last; n++) begin
      k = n - env.tx_check.lag;
      if (!env.source.flag_log[k%SYMBOL_LOG]) continue;
      good = (n < swap) ? precoded_ok(env, n, old_set) : precoded_ok(env, n, new_set);
      if (!good) begin
        wrong++;
        if (wrong <= 5) begin
          fail($sformatf(
               "PCS symbol %0d (swap at %0d) does not decode with the %s set",
               k,
               swap - env.tx_check.lag,
               (n < swap) ? "old" : "new"
               ));
        end
      end
    end
    return swap - env.tx_check.lag;
  endfunction

  function automatic longint next_start(longint k, int start_phase);
    longint r;
    r = ((k - start_phase) % BLOCK + BLOCK) % BLOCK;
    return (r == 0) ? k : k + BLOCK - r;
  endfunction

  task automatic new_set(ref int taps[NUM_PAIRS][THP_TAPS]);
    foreach (taps[p, k]) taps[p][k] = rand_range(4000) - 2000;
  endtask

  task automatic thp_commit_race(abt_env env);
    string         rate;
    bit            slow;
    bit            ok;
    bit            at_first;
    bit            legal;
    int            old_set        [NUM_PAIRS][THP_TAPS];
    int            next_set       [NUM_PAIRS][THP_TAPS];
    int            commits;
    int            echo_phase;
    int            start_phase;
    int            swap_epoch;
    int            base_epoch;
    int            expected_epoch;
    longint        base_swap;
    longint        first_precoded;
    longint        target;
    longint        k0;
    longint        k1;
    longint        swap;
    logic   [31:0] value;
    logic   [31:0] epoch_word;
    watchdog_limit = 4_000_000;
    rate = arg_string("rate", "5g");
    slow = slow_rate(rate);
    block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    commits = arg_int("commits", 8);
    if (!env.use_channel("short10m", rate)) return;
    env.start();
    env.reset_both();

    // a long ECHO state with the partner silent, no block limit
    env.write(REG_MODE, mode_word() | 32'(slow));
    env.write(REG_LIMIT, 32'h0008_0000);
    env.write(REG_GEAR, 32'hFFFF_3126);
    env.command(CMD_START);
    wait_in(env, ST_AGC, 8 * block_cycles, ok);
    if (ok) wait_in(env, ST_ECHO, 16 * block_cycles, ok);
    if (!ok) return;
    echo_phase = int'(env.source.count % BLOCK);
    env.symbols(400);
    if (!env.tx_check.align()) begin
      fail("TX path: DAC codes do not follow the bypassed PCS symbols");
      return;
    end

    // this test checks every precoded symbol against the set in force
    env.tx_check.aligned = 0;
    foreach (old_set[p, k]) old_set[p][k] = 0;
    start_phase = -1;
    base_swap   = -1;
    irq_clear(env);

    for (int i = 0; i < commits; i++) begin
      at_first = (i % 2 == 1);
      new_set(next_set);
      env.write_shadow(next_set);

      // commit timing
      first_precoded = -1;
      if (at_first) begin
        env.source.stop_at = env.source.count;
        env.symbols(2 * BLOCK_LEN);
        first_precoded = env.source.count + 120 + rand_range(BLOCK_LEN - 1);
        if (i == 1) first_precoded += 300;
        env.source.switch_at = first_precoded;
        env.source.stop_at = first_precoded + 3 * BLOCK_LEN;
        target = (i == 1) ? env.source.count : first_precoded - 35 + rand_range(70);
      end else begin
        if (env.source.switch_at < 0 || env.source.stop_at >= 0) begin
          env.source.switch_at = env.source.count + 8;
          env.source.stop_at   = -1;
          env.symbols(32);
        end
        target = next_start(env.source.count + 40, (start_phase < 0) ? echo_phase : start_phase);
        target += longint'(rand_range(70)) - 35;
      end
      while (env.source.count < target) @(negedge env.line_vif.clk);
      k0 = env.source.count;
      env.command(CMD_THP_COMMIT);
      k1 = env.source.count;

      // shadow writes are refused while the set is armed
      if (i == 1) begin
        env.read_expect(REG_STATUS, 32'h1 << STATUS_THP_ARMED, 32'h1 << STATUS_THP_ARMED,
                        "STATUS.THP_ARMED after a commit");
        env.expect_error(1'b1, shadow_addr(2, 7), 32'(next_set[2][7] ^ 14'h155));
        env.read_expect(shadow_addr(2, 7), 32'(next_set[2][7]), '1, "shadow after a refused write");
        check(env.source.count < first_precoded,
              "armed-set checks ran past the first precoded symbol");
      end

      // the swap and its epoch
      while (env.source.count < ((first_precoded > k1) ? first_precoded : k1) + 2 * BLOCK_LEN + 16)
      @(negedge env.line_vif.clk);
      env.symbols(64);
      env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_THP_ARMED, "STATUS.THP_ARMED after the swap");
      irq_expect(env, irq_bit(IRQ_THP_SWAP), '0, $sformatf("commit %0d", i));
      env.write(REG_IRQ_STATUS, irq_bit(IRQ_THP_SWAP));
      env.read(REG_EPOCH, epoch_word);
      swap_epoch = int'(epoch_word[31:16]);
      swap = find_swap(env, k0, old_set, next_set);
      note($sformatf(
           "commit %0d from PCS symbol %0d to %0d, first precoded %0d, swap at %0d, epoch %0d",
           i,
           k0,
           k1,
           first_precoded,
           swap,
           swap_epoch
           ));
      old_set = next_set;
      if (swap < 0) continue;

      // the first block-start swap sets the block grid of the PCS symbols
      if (start_phase < 0 && !at_first) begin
        start_phase = int'(swap % BLOCK);
        value = 32'((start_phase - echo_phase + BLOCK + 4) % BLOCK);
        check(value <= 8, $sformatf(
              "first block-start swap at phase %0d, ECHO began at PCS phase %0d",
              start_phase,
              echo_phase
              ));
        base_swap  = swap;
        base_epoch = swap_epoch;
      end

      // legal swap points for the commit window
      if (at_first && k1 + 3 < first_precoded) legal = swap == first_precoded;
      else if (at_first)
        legal = (swap == first_precoded && k0 <= first_precoded)
            || (start_phase >= 0 && swap % BLOCK == start_phase && swap > first_precoded
                && swap >= k0 && swap <= next_start(
            k1 + 3, start_phase
        ));
      else
        legal = start_phase >= 0 && swap % BLOCK == start_phase && swap >= k0 && swap <= next_start(
            k1 + 3, start_phase
        );
      check(
          legal, $sformatf(
          "commit %0d: swap at PCS symbol %0d is not the first swap point after the commit", i, swap
          ));
      if (base_swap >= 0) begin
        expected_epoch = int'(16'(base_epoch + (swap - base_swap) / BLOCK));
        check(swap_epoch == expected_epoch, $sformatf(
              "commit %0d: EPOCH.THP_SWAP %0d, the swap symbol lies in epoch %0d",
              i,
              swap_epoch,
              expected_epoch
              ));
      end
    end

    // an exchange that times out withdraws the armed set
    env.source.stop_at = env.source.count;
    env.command(CMD_STOP);
    wait_in(env, ST_IDLE, 4 * block_cycles, ok);
    if (!ok) return;
    fast_settings(env, slow, 16'hFFFF);
    env.write(REG_IRQ_ENABLE, '0);
    env.write(REG_LIMIT, 32'h0008_0040);
    quiet_partner(env);
    env.command(CMD_START);
    wait_in(env, ST_SILENT, 200 * block_cycles, ok);
    if (!ok) return;
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(16 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    wait_in(env, ST_EXCHANGE, 200 * block_cycles, ok);
    if (!ok) return;
    new_set(next_set);
    env.write_shadow(next_set);
    env.read(REG_EPOCH, epoch_word);
    irq_clear(env);
    env.command(CMD_THP_COMMIT);
    env.read_expect(REG_STATUS, 32'h1 << STATUS_THP_ARMED, 32'h1 << STATUS_THP_ARMED,
                    "STATUS.THP_ARMED in EXCHANGE");
    env.expect_error(1'b1, shadow_addr(1, 3), 32'h0000_0155);
    wait_fallback(env, 80 * block_cycles, ok);
    if (!ok) return;
    irq_expect(env, irq_bit(IRQ_TIMEOUT) | irq_bit(IRQ_FALLBACK), irq_bit(IRQ_THP_SWAP),
               "EXCHANGE timeout");
    check_fallback_state(env);
    env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_THP_ARMED,
                    "STATUS.THP_ARMED after the timeout");
    env.write(shadow_addr(1, 3), 32'h0000_0155);
    env.read_expect(shadow_addr(1, 3), 32'h0000_0155, '1, "shadow written after the timeout");

    // precoding after the withdrawal swaps nothing
    env.source.switch_at = env.source.count + 16;
    env.source.stop_at   = env.source.count + 4 * BLOCK_LEN;
    env.symbols(6 * BLOCK_LEN);
    irq_expect(env, '0, irq_bit(IRQ_THP_SWAP), "precoding after the withdrawal");
    env.read_expect(REG_EPOCH, epoch_word, 32'hFFFF_0000, "EPOCH.THP_SWAP after the withdrawal");
  endtask

  // FAST RETRAIN OVER BLOCK PHASES AND ECHO PARTITIONS
  // For each partition count the link trains on the control path and captures, and then
  // pcs_retrain_i comes at eight phases spread over the block and in the last cycle of a block,
  // which the sequencer sees only in the next block and so waits longest. Every restore must
  // raise pcs_rx_valid_o within the limit of the rate. At 2.5G the counts give 1 to 4 active
  // echo partitions.
  task automatic retrain_sweep(abt_env env);
    localparam int PHASES = 8;
    localparam int NUM_COUNTS = 4;
    int          counts       [NUM_COUNTS] = '{1, 3, 5, 8};
    bit          slow;
    bit          ok;
    int          epoch;
    int          limit;
    int          offset;
    int unsigned restores;
    int unsigned datas;
    longint      block_start;
    longint      request;
    longint      valid_at;
    longint      latency;
    longint      state_latency;
    longint      worst;
    int          worst_parts;
    int          worst_offset;
    watchdog_limit = 8_000_000;
    slow = link_slow();
    limit = slow ? RESTORE_LIMIT_2G5 : RESTORE_LIMIT;
    worst = -1;
    $display("RESULTS of retrain_sweep at %s, limit %0d cycles to pcs_rx_valid_o", rate_name(slow),
             limit);
    $display("ECHO_PARTS  request phase  cycles to DATA  cycles to pcs_rx_valid_o");
    foreach (counts[c]) begin
      echo_parts = counts[c];
      if (c == 0) begin
        setup(env, link_channel(), slow, 16'hFFFF, ok);
      end else begin
        env.command(CMD_STOP);
        wait_in(env, ST_IDLE, 4 * block_cycles, ok);
        if (!ok) return;
        env.write(REG_MODE, mode_word() | 32'(slow));
        train(env, ok);
      end
      if (!ok) return;
      env.read_expect(REG_STATUS, 32'(echo_parts) << 8, 32'h0000_0F00,
                      "STATUS.ECHO_PARTS in DATA");
      capture_or_write(env, slow, ok, epoch);
      if (!ok) return;

      for (int k = 0; k <= PHASES; k++) begin
        // the post-restore check of the last restore passes at its first block end
        env.clk_cycles(8 * block_cycles);
        irq_clear(env);
        restores = env.entries[ST_RESTORE];
        datas = env.entries[ST_DATA];
        block_start = env.cycles - phase(env) + 2 * block_cycles;
        offset = (k == PHASES) ? block_cycles - 1 :
            k * block_cycles / PHASES + int'(rand_range(block_cycles / PHASES - 1));
        request = block_start + offset;
        env.retrain_cycle = request;
        wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
        if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
        if (!ok) return;
        state_latency = env.state_since - request;
        wait_valid(env, 8 * block_cycles, valid_at);
        if (valid_at < 0) return;
        latency = valid_at - request;
        $display("%10d  %13d  %14d  %24d", echo_parts, offset, state_latency, latency);
        check(latency <= limit, $sformatf(
              "ECHO_PARTS %0d, request at block phase %0d: %0d cycles to pcs_rx_valid_o, limit %0d",
              echo_parts, offset, latency, limit));
        irq_expect(env, irq_bit(IRQ_RESTORE_DONE), irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(
                   IRQ_FALLBACK), $sformatf("restore at ECHO_PARTS %0d", echo_parts));
        if (latency > worst) begin
          worst = latency;
          worst_parts = echo_parts;
          worst_offset = offset;
        end
      end
    end
    $display("RESULTS of retrain_sweep: longest %0d cycles (ECHO_PARTS %0d, phase %0d), limit %0d",
             worst, worst_parts, worst_offset, limit);
  endtask

  // STOP DURING A RESTORE
  // The link captures and takes a retrain request, and the stop command reaches the block
  // while the restore loads its set, at +stops points spread from +stop_first to +stop_last
  // cycles after the entry to RESTORE. Each stop must give IDLE with no assertion, and the next
  // start must train to DATA again, without a symbol error where the link trains with the
  // register defaults. After the last stop a capture and a restore must complete.
  task automatic restore_stop(abt_env env);
    bit          slow;
    bit          ok;
    int          epoch;
    int          stops;
    int          first_offset;
    int          last_offset;
    int          window_low;
    int          window_high;
    int          target;
    int unsigned restores;
    int unsigned datas;
    longint      lead;
    longint      entry;
    longint      issued;
    longint      executed;
    watchdog_limit = defaults ? 40_000_000 : 8_000_000;
    slow = link_slow();
    echo_parts = arg_int("parts", NUM_ECHO_PARTS);
    window_low = slow ? 210 : 350;
    window_high = slow ? 1050 : 700;
    first_offset = arg_int("stop_first", slow ? 230 : 360);
    last_offset = arg_int("stop_last", slow ? 1030 : 680);
    stops = arg_int("stops", 2);
    lead = 10;
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    for (int i = 0; i <= stops; i++) begin
      capture_or_write(env, slow, ok, epoch);
      if (!ok) return;
      irq_clear(env);
      restores = env.entries[ST_RESTORE];
      datas = env.entries[ST_DATA];
      void'(retrain_soon(env));
      wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
      if (!ok) return;
      entry = env.state_since;

      // the last restore runs to its end
      if (i == stops) begin
        wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
        if (!ok) return;
        irq_expect(env, irq_bit(IRQ_RESTORE_DONE), irq_bit(IRQ_RESTORE_REFUSED) | irq_bit(
                   IRQ_FALLBACK), "restore after the stops");
        if (defaults) check_recovered(env, env.state_since, "restore after the stops");
        else begin
          env.symbols(16 * BLOCK_LEN);
          check(env.line_vif.link_state == ST_DATA, "link left DATA after the restore");
        end
        break;
      end

      // the stop, placed by the command latency of the last one
      target = (stops > 1) ? first_offset + i * (last_offset - first_offset) / (stops - 1) :
          first_offset;
      while (env.cycles < entry + target - lead) @(negedge env.line_vif.clk);
      if (env.line_vif.link_state != ST_RESTORE) begin
        fail($sformatf("RESTORE left before the stop, state %0d", env.line_vif.link_state));
        return;
      end
      issued = env.cycles;
      env.command(CMD_STOP);
      if (env.line_vif.link_state != ST_IDLE) begin
        fail($sformatf("state %0d when the stop command completed", env.line_vif.link_state));
        return;
      end
      executed = env.state_since - 2;
      lead = executed - issued;
      $display("RESULTS of restore_stop at %s, ECHO_PARTS %0d: stop %0d reached the block %0d cycles after the entry to RESTORE",
               rate_name(slow), echo_parts, i, executed - entry);
      check(executed - entry >= window_low && executed - entry <= window_high, $sformatf(
            "the stop reached the block %0d cycles into RESTORE, outside %0d to %0d",
            executed - entry, window_low, window_high));
      check(env.entries[ST_DATA] == datas, "DATA entered before the stop");
      irq_expect(env, '0, irq_bit(IRQ_RESTORE_DONE), "stop during the restore");

      // the transform paths settle in IDLE, then a full training
      env.clk_cycles(8 * block_cycles);
      check(env.line_vif.link_state == ST_IDLE, "link left IDLE without a command");
      train(env, ok);
      if (!ok) return;
      if (defaults) clean_window(env, $sformatf("DATA after stop %0d", i));
    end
  endtask

  // JUMP FREEZE AT A STOP
  // One pair loses the partner's signal for six blocks and freezes on the jump, and a stop
  // follows at once. Leaving DATA ends every jump freeze, so no STATUS read in IDLE may show a
  // frozen pair. With +restart=1 a start follows the stop as soon as the bus allows, and no
  // STATUS read in AGC may show the pair frozen while no ADC sample has clipped.
  task automatic jump_stop(abt_env env);
    localparam int LOST_BLOCKS = 6;
    bit                 slow;
    bit                 ok;
    bit                 restart;
    int                 pair;
    int                 hold_blocks;
    int                 idle_reads;
    int                 agc_reads;
    int                 frozen_reads;
    logic        [31:0] freeze;
    logic        [31:0] irq;
    longint             first;
    longint             stopped;
    longint             started;
    poll_t              polls        [$];
    defaults = 1;
    full_training = 1;
    slow = link_slow();
    restart = arg_int("restart", 0) != 0;
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    env.read(REG_FREEZE, freeze);
    hold_blocks = int'(freeze[7:0]);
    pair = rand_range(NUM_PAIRS - 1);
    irq_clear(env);

    // the jump
    env.frontend.through_off[pair] = 1'b1;
    first = env.cycles;
    while (env.cycles < first + LOST_BLOCKS * block_cycles) poll_status(env, polls);
    env.frontend.through_off[pair] = 1'b0;
    env.status(freeze);
    if (!freeze[20+pair] || freeze[3:0] != ST_DATA) begin
      fail($sformatf("pair %0d not frozen in DATA after %0d blocks without the partner's signal, STATUS 0x%08h",
                     pair, LOST_BLOCKS, freeze));
      return;
    end
    note($sformatf("pair %0d without the partner's signal from cycle %0d to %0d, STATUS.FREEZE 0x%h",
                   pair, first, env.cycles, freeze[23:20]));

    // the stop, and with +restart the start right behind it
    polls.delete();
    stopped = env.cycles;
    env.command(CMD_STOP);
    started = -1;
    if (restart) begin
      quiet_partner(env);
      env.command(CMD_START);
      started = env.cycles;
    end
    while (env.cycles < stopped + (hold_blocks + 8) * block_cycles) poll_status(env, polls);
    env.read(REG_IRQ_STATUS, irq);

    idle_reads = 0;
    agc_reads = 0;
    frozen_reads = 0;
    foreach (polls[i]) begin
      if (polls[i].status[3:0] == ST_IDLE) begin
        idle_reads++;
        if (polls[i].status[23:20] != '0) begin
          frozen_reads++;
          if (frozen_reads <= 4)
            fail($sformatf("STATUS.FREEZE 0x%h in IDLE, %0d cycles after the stop command",
                           polls[i].status[23:20], polls[i].start - stopped));
        end
      end else if (polls[i].status[3:0] == ST_AGC) begin
        agc_reads++;
        if (polls[i].status[20+pair]) begin
          frozen_reads++;
          if (frozen_reads <= 4)
            fail($sformatf("pair %0d frozen in AGC, %0d cycles after the start command", pair,
                           polls[i].start - started));
        end
      end else begin
        fail($sformatf("state %0d after the stop", polls[i].status[3:0]));
      end
    end
    $display("RESULTS of jump_stop at %s, pair %0d, hold %0d blocks: %0d STATUS reads in IDLE and %0d in AGC, %0d with the pair frozen%s",
             rate_name(slow), pair, hold_blocks, idle_reads, agc_reads, frozen_reads,
             restart ? $sformatf(", start command done %0d cycles after the stop command",
                                 started - stopped) : "");
    if (restart) begin
      check(agc_reads >= hold_blocks, $sformatf("only %0d STATUS reads in AGC", agc_reads));
      check(!irq[IRQ_CLIP], "an ADC sample clipped after the start, so a freeze in AGC is not the jump's");
    end else begin
      check(idle_reads >= hold_blocks, $sformatf("only %0d STATUS reads in IDLE", idle_reads));
    end
  endtask

  // THAW AT A NEW MSE LEVEL
  // MSE_THRESH.EQ is raised to 0x3000 in DATA. One pair loses the partner's signal for two
  // blocks and gets it back with +noise_db more plant noise, so that its PAIR_MSE settles under
  // the EQ exit level but over the jump level of its held long-term MSE. The pair must freeze,
  // thaw within the hold time of its PAIR_MSE going under the EQ exit level, stay thawed to the
  // end of the run, and raise no retrain request.
  task automatic jump_thaw(abt_env env);
    localparam int LOST_BLOCKS = 2;
    localparam int QUIET_BLOCKS = 20;
    localparam int RUN_BLOCKS = 100;
    localparam logic [31:0] THRESHOLDS = 32'hB100_3000;
    localparam logic [31:0] FREEZE_WORD = 32'h1000_0008;
    bit                 slow;
    bit                 ok;
    bit                 over;
    int                 pair;
    int                 hold_blocks;
    int                 late_reads;
    int                 late_frozen;
    int                 settled_reads;
    int unsigned        restores;
    int unsigned        datas;
    real                noise_db;
    real                settled;
    logic        [15:0] eq_exit;
    logic        [15:0] floor;
    logic        [31:0] mse;
    logic        [31:0] status;
    longint             first;
    longint             last;
    longint             under;
    longint             thaw_by;
    longint             frozen_first;
    longint             thawed;
    longint             mse_read;
    defaults = 1;
    full_training = 1;
    slow = link_slow();
    noise_db = arg_real("noise_db", 25.75);
    setup(env, link_channel(), slow, 16'hFFFF, ok);
    if (!ok) return;
    env.write(REG_MSE_THRESH, THRESHOLDS);
    env.write(REG_FREEZE, FREEZE_WORD);
    hold_blocks = int'(FREEZE_WORD[7:0]);
    eq_exit = THRESHOLDS[15:0];
    floor = {THRESHOLDS[27:16], 4'h0};
    env.symbols(QUIET_BLOCKS * BLOCK_LEN);
    pair = rand_range(NUM_PAIRS - 1);
    irq_clear(env);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];

    // the event, and the noise step when the signal comes back
    env.frontend.through_off[pair] = 1'b1;
    first = env.cycles;
    env.clk_cycles(LOST_BLOCKS * block_cycles);
    env.frontend.through_off[pair] = 1'b0;
    env.frontend.noise_gain[pair] = 10.0 ** (noise_db / 20.0);
    last = env.cycles;
    note($sformatf("pair %0d without the partner's signal from cycle %0d to %0d, then %0.2f dB more noise",
                   pair, first, last, noise_db));

    // PAIR_MSE and STATUS read in turn to the end of the run
    over = 1'b0;
    under = -1;
    thaw_by = -1;
    frozen_first = -1;
    thawed = -1;
    late_reads = 0;
    late_frozen = 0;
    settled = 0.0;
    settled_reads = 0;
    while (env.cycles < last + RUN_BLOCKS * block_cycles) begin
      env.read(REG_PAIR + 16'(16 * pair), mse);
      mse_read = env.cycles;
      if (mse[15:0] >= eq_exit) over = 1'b1;
      if (over && under < 0 && mse[15:0] < eq_exit) begin
        under = mse_read;
        thaw_by = under + (hold_blocks + 2) * block_cycles;
        note($sformatf("pair %0d: PAIR_MSE 0x%04h under the EQ exit level %0d cycles after the event",
                       pair, mse[15:0], under - last));
      end
      env.status(status);
      if (status[3:0] != ST_DATA) break;
      if (status[20+pair] && frozen_first < 0) frozen_first = env.cycles;
      if (!status[20+pair] && frozen_first >= 0 && thawed < 0) thawed = env.cycles;
      if (thaw_by >= 0 && mse_read >= thaw_by) begin
        late_reads++;
        settled += real'(mse[15:0]);
        settled_reads++;
        if (status[20+pair]) begin
          late_frozen++;
          if (late_frozen <= 4)
            fail($sformatf("pair %0d frozen %0d cycles after its PAIR_MSE went under the EQ exit level, PAIR_MSE 0x%04h, hold %0d blocks",
                           pair, env.cycles - under, mse[15:0], hold_blocks));
        end
      end
    end
    if (settled_reads > 0) settled /= real'(settled_reads);
    $display("RESULTS of jump_thaw at %s, pair %0d, %0.2f dB more noise: frozen %0d, thawed %0d, PAIR_MSE under 0x%04h %0d cycles after the event, mean PAIR_MSE after that 0x%04h, frozen in %0d of %0d STATUS reads from %0d blocks after it",
             rate_name(slow), pair, noise_db, frozen_first - last, thawed - last, eq_exit,
             under - last, int'(settled), late_frozen, late_reads, hold_blocks + 2);
    check(frozen_first >= 0, $sformatf("pair %0d never frozen by the event", pair));
    check(over, $sformatf("PAIR_MSE of pair %0d never read at or above the EQ exit level", pair));
    check(under >= 0, $sformatf("PAIR_MSE of pair %0d never back under the EQ exit level", pair));
    check(late_reads >= RUN_BLOCKS / 2, $sformatf("only %0d STATUS reads after the thaw bound",
                                                  late_reads));

    // the case needs a level over the jump level of the held long-term MSE
    check(settled > real'(floor) && settled < real'(eq_exit), $sformatf(
          "mean PAIR_MSE 0x%04h of pair %0d is not between the jump floor 0x%04h and the EQ exit level, the noise step does not fit",
          int'(settled), pair, floor));
    check(env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] == datas
          && env.entries[ST_RESTORE] == restores, "the link left DATA");
    irq_expect(env, '0, irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK) | irq_bit(
               IRQ_RESTORE_DONE) | irq_bit(IRQ_CLIP), "thaw at a new MSE level");
  endtask

  // SNAPSHOT OF AN EARLIER TRAINING
  // The link captures and then trains again, after a stop and a start (+path=stop) or after a
  // cable swap whose restore fails its MSE check (+path=fallback). About 20 blocks into the new
  // DATA, before any capture of that training, a retrain request comes on pcs_retrain_i or as
  // CMD.RETRAIN (+request=cmd). The restore must put back the running link or refuse and fall
  // back: no decision may be wrong while pcs_rx_valid_o is high, and RESTORE_DONE may only come
  // where the running training has captured a set of its own. A training invalidates the
  // snapshot on entry to LISTEN or AGC, so STATUS.SNAP_VALID must read zero in the new
  // training until it captures, and the request must then fall back without RESTORE.
  task automatic snap_stale(abt_env env);
    localparam int NEW_DATA_BLOCKS = 20;
    string              channel;
    string              path;
    bit                 slow;
    bit                 ok;
    bit                 by_command;
    bit                 captured_now;
    bit                 loaded;
    int                 epoch;
    int unsigned        restores;
    int unsigned        datas;
    logic        [31:0] irq;
    logic        [31:0] window;
    longint             errors;
    longint             checked;
    longint             limit;
    defaults = 1;
    full_training = 1;
    channel = link_channel();
    slow = link_slow();
    path = arg_string("path", "stop");
    by_command = arg_string("request", "pin") == "cmd";
    if (path != "stop" && path != "fallback") begin
      fail({"unknown path ", path});
      return;
    end
    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    capture(env, slow, ok, epoch);
    if (!ok) return;

    // a new training, after a stop or after a failed post-restore check
    if (path == "stop") begin
      env.command(CMD_STOP);
      wait_in(env, ST_IDLE, 4 * block_cycles, ok);
      if (!ok) return;
      env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                      "STATUS.SNAP_VALID in IDLE after the stop");
    end else begin
      if (!env.swap_channel(other_channel(channel), rate_name(slow))) return;
      env.symbols(16 * BLOCK_LEN);
      irq_clear(env);
      restores = env.entries[ST_RESTORE];
      datas = env.entries[ST_DATA];
      env.command(CMD_RETRAIN);
      wait_entry(env, ST_RESTORE, restores, 4 * block_cycles, ok);
      if (ok) wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
      if (!ok) return;
      env.read(REG_RESTORE, window);
      wait_fallback(env, (longint'(window[15:0]) + 8) * block_cycles, ok);
      if (!ok) return;
      irq_expect(env, irq_bit(IRQ_MSE_CHECK_FAIL) | irq_bit(IRQ_FALLBACK), '0,
                 "restore onto the other cable");
    end
    irq_clear(env);
    train(env, ok);
    if (!ok) return;
    env.symbols(NEW_DATA_BLOCKS * BLOCK_LEN);
    env.read(REG_IRQ_STATUS, irq);
    captured_now = irq[IRQ_CAPTURE_DONE];
    report_mse(env, $sformatf("%0d blocks into the new DATA", NEW_DATA_BLOCKS));

    // a training invalidates the snapshot on entry to LISTEN or AGC
    if (!captured_now) begin
      env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_SNAP_VALID,
                      "STATUS.SNAP_VALID in a new training before its first capture");
    end

    // the request, with every decision checked while pcs_rx_valid_o is high
    irq_clear(env);
    foreach (env.sink.errors[p]) begin
      env.sink.errors[p]  = 0;
      env.sink.checked[p] = 0;
    end
    env.sink.check_from = env.sink.count;
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    if (by_command) env.command(CMD_RETRAIN);
    else void'(retrain_soon(env));
    env.wait_leave(ST_DATA, 4 * block_cycles, ok);
    if (ok && env.line_vif.link_state == ST_RESTORE) env.wait_leave(ST_RESTORE, 8 * RESTORE_LIMIT, ok);
    loaded = env.line_vif.link_state == ST_DATA;
    if (ok && loaded) begin
      env.read(REG_RESTORE, window);
      limit = env.cycles + (longint'(window[15:0]) + 8) * block_cycles;
      while (env.cycles < limit && env.line_vif.link_state == ST_DATA) @(negedge env.line_vif.clk);
    end
    env.sink.check_from = -1;
    env.read(REG_IRQ_STATUS, irq);
    errors  = 0;
    checked = 0;
    foreach (env.sink.errors[p]) begin
      errors += env.sink.errors[p];
      checked += env.sink.checked[p];
    end
    $display("RESULTS of snap_stale (%s, request by %s) on %s at %s: %s, state %0d, IRQ_STATUS 0x%03h, capture in the new training %0d, %0d wrong of %0d decisions while pcs_rx_valid_o was high",
             path, by_command ? "CMD.RETRAIN" : "pcs_retrain_i", env.channel.name, rate_name(slow),
             loaded ? "restored" : "no restore", env.line_vif.link_state, irq[NUM_IRQ-1:0],
             captured_now, errors, checked);
    if (!ok) return;
    check(errors == 0, $sformatf("%0d wrong decisions while pcs_rx_valid_o was high", errors));
    if (irq[IRQ_RESTORE_DONE] && !captured_now)
      fail("RESTORE_DONE with no capture in the running training: a set of the earlier training was loaded");
    if (!loaded) begin
      check(irq[IRQ_FALLBACK], "the request neither restored the link nor fell back to training");
      check_fallback_state(env);
    end
    if (!captured_now) begin
      check(env.entries[ST_RESTORE] == restores, "RESTORE entered with no valid snapshot");
    end
  endtask

  // WANDER ON A TRAINED LINK
  // Slicer MSE of every pair over windows of 4,096 symbols in DATA, without a wander on the
  // plant and with a sine of each amplitude and period of the lists on one pair. Each wander
  // runs 1,024 symbols before its window and is then taken off for 1,024 symbols.
  localparam int WANDER_WINDOW = 4096;
  localparam int WANDER_LEAD = 1024;

  typedef struct {
    real     lsb;
    real     period;
    window_t rx;
  } wander_row_t;

  function automatic real mean_db(real values[$]);
    real sum;
    sum = 0.0;
    foreach (values[i]) sum += values[i];
    return db10(sum / real'(values.size()));
  endfunction

  task automatic wander_window(input abt_env env, input int pair, input string kind,
                               input real lsb, input real period, output window_t rx);
    real reg_mse[NUM_PAIRS];
    env.frontend.set_wander(lsb > 0.0 ? pair : -1, kind, lsb, period, 0);
    env.symbols(WANDER_LEAD);
    measure_mse(env, WANDER_WINDOW, reg_mse, rx);
    env.frontend.set_wander(-1, kind, 0.0, period, 0);
    env.symbols(WANDER_LEAD);
  endtask

  task automatic wander_lift(abt_env env);
    string       channel;
    string       kind;
    bit          slow;
    bit          ok;
    int          pair;
    int unsigned datas;
    real         lsbs     [$];
    real         periods  [$];
    real         quiet    [NUM_PAIRS][$];
    real         lift;
    real         other;
    real         best_gap;
    window_t     rx;
    wander_row_t rows     [$];
    defaults = 1;
    full_training = 1;
    channel = arg_string("channel", "ref100m");
    slow = link_slow();
    pair = arg_int("lift_pair", 1);
    kind = arg_string("lift_kind", "sine");
    if (!arg_reals("lift_lsbs", lsbs)) lsbs = '{2.0, 4.0, 8.0};
    if (!arg_reals("lift_periods", periods)) periods = '{256.0, 1024.0, 4096.0};
    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    datas = env.entries[ST_DATA];

    // quiet windows at the start and the end, wander windows between them
    wander_window(env, pair, kind, 0.0, 1.0, rx);
    rows.push_back('{0.0, 0.0, rx});
    foreach (lsbs[a]) begin
      foreach (periods[t]) begin
        wander_window(env, pair, kind, lsbs[a], periods[t], rx);
        rows.push_back('{lsbs[a], periods[t], rx});
      end
    end
    wander_window(env, pair, kind, 0.0, 1.0, rx);
    rows.push_back('{0.0, 0.0, rx});
    foreach (rows[i]) begin
      if (rows[i].lsb == 0.0) foreach (quiet[p]) quiet[p].push_back(rows[i].rx.mse[p]);
    end

    $display("RESULTS of wander_lift (make test), %s at %s with the register defaults, %s wander on pair %0d",
             channel, rate_name(slow), kind, pair);
    $display("slicer MSE in dB over %0d symbols, each window %0d symbols after the wander started",
             WANDER_WINDOW, WANDER_LEAD);
    $display("  LSB  period  pair 0  pair 1  pair 2  pair 3  lift of pair %0d  symbol errors", pair);
    best_gap = -999.0;
    foreach (rows[i]) begin
      lift = db10(rows[i].rx.mse[pair]) - mean_db(quiet[pair]);
      other = -999.0;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (p != pair && db10(rows[i].rx.mse[p]) - mean_db(quiet[p]) > other)
          other = db10(rows[i].rx.mse[p]) - mean_db(quiet[p]);
      end
      if (rows[i].lsb == lsbs[lsbs.size()-1] && lift - other > best_gap) best_gap = lift - other;
      $display("%5.1f  %6.0f  %6.2f  %6.2f  %6.2f  %6.2f  %14.2f  %s", rows[i].lsb,
               rows[i].period, db10(rows[i].rx.mse[0]), db10(rows[i].rx.mse[1]),
               db10(rows[i].rx.mse[2]), db10(rows[i].rx.mse[3]), lift,
               pair_counts(rows[i].rx.errors));
    end

    // The wander must reach the slicer: at the largest amplitude the pair's MSE rises by more
    // than that of any other pair in at least one window.
    check(best_gap >= 0.5, $sformatf(
          "pair %0d: slicer MSE with a %0.1f LSB wander at most %0.2f dB above the other pairs' change",
          pair, lsbs[lsbs.size()-1], best_gap));
    foreach (rows[i]) begin
      if (rows[i].lsb == 0.0) begin
        foreach (rows[i].rx.errors[p]) begin
          check(rows[i].rx.errors[p] == 0, $sformatf(
                "pair %0d: %0d symbol errors without a wander", p, rows[i].rx.errors[p]));
        end
      end
    end
    check(env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] == datas,
          "the link left DATA during the wander windows");
  endtask

  // SUDDEN TX PEAK IN DATA
  // A burst of PCS levels that the reference model (dv/model/tx_peak_study.py) finds to make
  // the spectrum peak of the echo estimate grow several times from one block to the next:
  // DAC codes near zero for some blocks, then a tone at the bin where each pair's first echo
  // partition is largest. Every burst starts at a random block phase. No pair may freeze and
  // no symbol may be wrong. The cancellation over a window that holds the burst's echo must
  // meet the requirement's target, and over a window 2,048 symbols after the burst it must be
  // back within the DATA margin of the window before the bursts. The burst window is held to the
  // target alone, because even a shift taken from each block's own sums leaves the block that
  // carries the tone's peak coarser in the 16-bit output word.
  localparam int PEAK_BURSTS = 3;
  localparam int PEAK_LEAD_BLOCKS = 24;  // DAC codes kept ahead of a burst for the replay
  localparam int PEAK_TAIL_BLOCKS = 10;
  localparam real PEAK_GROWTH_MIN = 2.0;
  localparam real PEAK_CANCEL_DB = 50.0;  // the requirement's combined cancellation

  function automatic bit study_report(string report, string key, ref real values[$]);
    if (report.len() == 0 || !json_reals(report, key, values)) begin
      fail($sformatf("no %s in the report of tx_peak_study.py", key));
      return 0;
    end
    return 1;
  endfunction

  function automatic string run_peak_study(abt_env env, string options, string name);
    string report;
    int    status;
    report = {env.out_dir, "/", name};
    status = $system($sformatf("%s dv/model/tx_peak_study.py %s --json > %s",
                               arg_string("python", "python3"), options, report));
    if (status != 0) begin
      fail($sformatf("tx_peak_study.py %s failed with status %0d", options, status));
      return "";
    end
    return read_text(report);
  endfunction

  function automatic bit dump_dac(abt_env env, longint first, longint last, string path);
    int fd;
    if (first < env.tx_check.count - SYMBOL_LOG + 8 || last > env.tx_check.count) begin
      fail($sformatf("DAC codes %0d to %0d are not in the log", first, last));
      return 0;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail({"cannot write ", path});
      return 0;
    end
    $fwrite(fd, "# dac0..3\n");
    for (longint n = first; n < last; n++) begin
      $fwrite(fd, "%0d %0d %0d %0d\n", env.tx_check.dac_log[0][n%SYMBOL_LOG],
              env.tx_check.dac_log[1][n%SYMBOL_LOG], env.tx_check.dac_log[2][n%SYMBOL_LOG],
              env.tx_check.dac_log[3][n%SYMBOL_LOG]);
    end
    $fclose(fd);
    return 1;
  endfunction

  task automatic tx_peak(abt_env env);
    string          channel;
    string          options;
    string          report;
    string          dump;
    bit             slow;
    bit             ok;
    int             lag;
    int             burst_len;
    int unsigned    datas;
    int             clipped;
    longint         start;
    longint         first_strobe;
    longint         last;
    real            values      [$];
    real            ahead      [NUM_PAIRS];
    real            during      [PEAK_BURSTS][NUM_PAIRS];
    real            later       [PEAK_BURSTS][NUM_PAIRS];
    real            growth      [PEAK_BURSTS];
    window_t        rx          [PEAK_BURSTS];
    defaults = 1;
    full_training = 1;
    channel = arg_string("channel", "ref100m");
    slow = link_slow();
    options = $sformatf("--channel %s --rate %s", channel, rate_name(slow));

    // stimulus from the model
    void'($system({"mkdir -p ", env.out_dir}));
    report = run_peak_study(env, options, "tx_peak_study.json");
    if (!study_report(report, "bins", values) || values.size() != NUM_PAIRS) return;
    foreach (env.source.burst_bins[p]) env.source.burst_bins[p] = int'(values[p]);
    if (!study_report(report, "amplitude", values)) return;
    env.source.burst_amplitude = values[0];
    if (!study_report(report, "quiet_blocks", values)) return;
    env.source.burst_quiet = int'(values[0]) * BLOCK_LEN;
    if (!study_report(report, "tone_blocks", values)) return;
    env.source.burst_tone = int'(values[0]) * BLOCK_LEN;
    if (!study_report(report, "growth_min", values)) return;
    note($sformatf("model: tone bins %0d %0d %0d %0d, %0d quiet and %0d tone symbols, peak growth at least %0.2f over every block phase",
                   env.source.burst_bins[0], env.source.burst_bins[1], env.source.burst_bins[2],
                   env.source.burst_bins[3], env.source.burst_quiet, env.source.burst_tone,
                   values[0]));
    check(values[0] > PEAK_GROWTH_MIN, $sformatf(
          "the model's burst grows the estimate peak only %0.2f times", values[0]));
    burst_len = env.source.burst_quiet + env.source.burst_tone;

    setup(env, channel, slow, 16'hFFFF, ok);
    if (!ok) return;
    datas = env.entries[ST_DATA];
    env.symbols(16 * BLOCK_LEN);

    // cancellation before the bursts
    env.symbols(2200);
    last = env.frontend.count - 1100;
    if (!env.frontend.save_window(last, 1024, 1023)) return;
    lag = env.frontend.find_lag(last, 1024, 1023);
    if (lag < 0) return;
    env.frontend.cancellation(lag, ahead);
    note($sformatf("cancellation before the bursts: %0.1f %0.1f %0.1f %0.1f dB, lag %0d", ahead[0],
                   ahead[1], ahead[2], ahead[3], lag));

    irq_clear(env);
    freeze_monitor_start();
    clipped = env.frontend.clipped;
    for (int b = 0; b < PEAK_BURSTS; b++) begin
      first_strobe = env.sink.count;
      start = env.source.count + 256 + longint'(rand_range(BLOCK_LEN - 1));
      env.source.burst_at = start;
      while (env.source.count < start + burst_len) @(negedge env.line_vif.clk);
      env.source.burst_at = -1;

      // the burst's echo lies in the window of 1,024 samples from 104 before its DAC codes
      last = start + env.tx_check.lag + burst_len + 600;
      while (env.frontend.count < last + 1032 || env.tx_check.count < start + env.tx_check.lag
             + (PEAK_TAIL_BLOCKS + 5) * BLOCK_LEN + burst_len) begin
        @(negedge env.line_vif.clk);
      end
      if (!env.frontend.save_window(last, 1024, 1023)) return;
      env.frontend.cancellation(lag, during[b]);
      dump = $sformatf("%s/tx_peak_dac%0d.txt", env.out_dir, b);
      if (!dump_dac(env, start + env.tx_check.lag - PEAK_LEAD_BLOCKS * BLOCK_LEN,
                    start + env.tx_check.lag + burst_len + PEAK_TAIL_BLOCKS * BLOCK_LEN, dump))
        return;
      env.symbols(1024);
      rx[b] = rx_window(env, first_strobe, env.sink.count);
      note($sformatf("burst %0d from PCS symbol %0d, block phase %0d: cancellation %0.1f %0.1f %0.1f %0.1f dB, symbol errors %s",
                     b, start, (start + env.tx_check.lag) % BLOCK_LEN, during[b][0], during[b][1],
                     during[b][2], during[b][3], pair_counts(rx[b].errors)));
      env.symbols(2048 + 1100);
      last = env.frontend.count - 1100;
      if (!env.frontend.save_window(last, 1024, 1023)) return;
      env.frontend.cancellation(lag, later[b]);
    end
    freeze_monitor.on = 1'b0;

    // the bursts as they left the DAC, against the model
    for (int b = 0; b < PEAK_BURSTS; b++) begin
      growth[b] = -1.0;
      report = run_peak_study(env, $sformatf("%s --dac %s/tx_peak_dac%0d.txt", options,
                                             env.out_dir, b), $sformatf("tx_peak_replay%0d.json", b));
      if (study_report(report, "growth_min", values)) growth[b] = values[0];
    end

    $display("RESULTS of tx_peak (make test), %s at %s with the register defaults", channel,
             rate_name(slow));
    $display("cancellation in dB of the window before the bursts: %5.1f %5.1f %5.1f %5.1f",
             ahead[0], ahead[1], ahead[2], ahead[3]);
    $display("burst  peak growth (model, DAC codes seen)  cancellation over the burst  2,048 symbols later  symbol errors");
    for (int b = 0; b < PEAK_BURSTS; b++) begin
      $display("%5d  %37.2f  %5.1f %5.1f %5.1f %5.1f  %5.1f %5.1f %5.1f %5.1f  %13s", b, growth[b],
               during[b][0], during[b][1], during[b][2], during[b][3], later[b][0], later[b][1],
               later[b][2], later[b][3], pair_counts(rx[b].errors));
    end
    $display("frozen cycles per pair over the bursts: %0d %0d %0d %0d", freeze_monitor.frozen[0],
             freeze_monitor.frozen[1], freeze_monitor.frozen[2], freeze_monitor.frozen[3]);
    report_jump_levels();

    for (int b = 0; b < PEAK_BURSTS; b++) begin
      check(growth[b] > PEAK_GROWTH_MIN, $sformatf(
            "burst %0d: the DAC codes grow the estimate peak only %0.2f times in the model", b,
            growth[b]));
      for (int p = 0; p < NUM_PAIRS; p++) begin
        check(during[b][p] >= PEAK_CANCEL_DB, $sformatf(
              "burst %0d, pair %0d: cancellation %0.1f dB over the burst, target %0.1f dB", b, p,
              during[b][p], PEAK_CANCEL_DB));
        check(later[b][p] >= ahead[p] - abt_top_tests_pkg::DATA_CANCEL_MARGIN_DB, $sformatf(
              "burst %0d, pair %0d: cancellation %0.1f dB 2,048 symbols after the burst, %0.1f dB before the bursts",
              b, p, later[b][p], ahead[p]));
        check(rx[b].errors[p] == 0, $sformatf("burst %0d, pair %0d: %0d symbol errors", b, p,
                                              rx[b].errors[p]));
      end
    end
    foreach (freeze_monitor.frozen[p]) begin
      check(freeze_monitor.frozen[p] == 0, $sformatf(
            "pair %0d frozen for %0d cycles over the bursts", p, freeze_monitor.frozen[p]));
    end
    check(env.frontend.clipped == clipped, $sformatf(
          "%0d ADC samples clipped during the bursts, which the stimulus must not cause",
          env.frontend.clipped - clipped));
    irq_expect(env, '0, irq_bit(IRQ_CLIP) | irq_bit(IRQ_FREEZE_LIMIT) | irq_bit(IRQ_FALLBACK),
               "TX peak bursts");
    check(env.line_vif.link_state == ST_DATA && env.entries[ST_DATA] == datas,
          "the link left DATA during the bursts");
  endtask

endpackage

// Top-level tests of links that run with fewer active echo partitions.
package abt_top_partition_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  localparam logic [15:0] SNAP_MARK = 16'hA55A;
  localparam int HEADER_ROW = 240;
  localparam int PAIR_RECORD = 56;
  localparam int NUM_RECORDS = 60;
  localparam int ROW_WORDS = 7;  // window words that carry row bits
  localparam int RESTORE_LIMIT = 1536;  // cycles from request to DATA at 5G
  localparam int RECOVERY_SYMBOLS = 4096;  // MSE back within 1 dB after a restore
  localparam real MIN_CANCEL_DB = 50.0;
  localparam real MSE_RECOVERY_DB = 1.0;

  // A pair cannot cancel the echo that lies beyond its active taps. The bound
  // is rebuilt on the measured window itself, and the slack covers the
  // correlation of the other residual with that echo over one window.
  localparam real BOUND_SLACK_DB = 2.0;

  typedef logic [203:0] row_t;

  int block_cycles = 64;

  // Every test runs in a process of its own, which Verilator compiles as a coroutine of its own.
  // In a single coroutine the helpers inlined into every test made one C++ function of over
  // 150,000 lines, whose compile did not finish within half an hour.
  task automatic run(abt_env env, string name);
    case (name)
      "parts_link":
      fork
        parts_link(env);
      join
      "parts_change":
      fork
        parts_change(env);
      join
      default: fail({"unknown test ", name});
    endcase
  endtask

  // ACTIVE SET
  function automatic int active_echo(bit slow, int echo_parts);
    return slow ? (echo_parts + 1) / 2 : echo_parts;
  endfunction

  function automatic bit record_active(bit slow, int echo_parts, int id);
    int part;
    if (id >= PAIR_RECORD) return 1;
    part = id % NUM_PARTS;
    if (part < NUM_ECHO_PARTS) return part < active_echo(slow, echo_parts);
    return !slow || (part - NUM_ECHO_PARTS) % 2 == 0;
  endfunction

  function automatic int record_count(bit slow, int echo_parts);
    return NUM_PAIRS * (active_echo(slow, echo_parts) + (slow ? 3 : 6)) + NUM_PAIRS;
  endfunction

  // Cancellation that the active echo taps can reach at most, from the plant's
  // responses and a white TX signal.
  function automatic real truncation_bound_db(abt_channel ch, int pair, int taps_kept);
    real total;
    real tail;
    real tap;
    total = 0.0;
    tail  = 0.0;
    for (int k = 0; k < ch.echo_taps; k++) begin
      tap = real'(ch.echo[pair][k]);
      total += tap * tap;
      if (k >= taps_kept) tail += tap * tap;
    end
    for (int s = 0; s < NUM_PAIRS - 1; s++) begin
      for (int k = 0; k < ch.next_taps; k++) begin
        tap = real'(ch.next[pair][s][k]);
        total += tap * tap;
      end
    end
    if (tail == 0.0) return 999.0;
    return db10(total / tail);
  endfunction

  // SNAPSHOT WINDOW
  function automatic logic [15:0] snap_addr(int row, int word);
    return REG_SNAP + 16'(4 * (8 * row + word));
  endfunction

  // Fill of rows that no capture may touch.
  function automatic logic [31:0] fill_word(int row, int word);
    logic [31:0] value;
    value = {8'hC3 ^ 8'(word), 8'(row), 8'h5A, 8'(17 * row + word)};
    if (word == 6) value = value & 32'h0000_0FFF;
    return value;
  endfunction

  task automatic read_row(input abt_env env, input int row, output logic [31:0] words[ROW_WORDS]);
    for (int w = 0; w < ROW_WORDS; w++) env.read(snap_addr(row, w), words[w]);
  endtask

  function automatic row_t row_of(logic [31:0] words[ROW_WORDS]);
    row_t row;
    for (int w = 0; w < 6; w++) row[32*w+:32] = words[w];
    row[203:192] = words[6][11:0];
    return row;
  endfunction

  task automatic fill_inactive(abt_env env, bit slow, int echo_parts);
    int records;
    records = 0;
    for (int id = 0; id < PAIR_RECORD; id++) begin
      if (record_active(slow, echo_parts, id)) continue;
      records++;
      for (int r = 0; r < 4; r++) begin
        for (int w = 0; w < ROW_WORDS; w++)
        env.write(snap_addr(4 * id + r, w), fill_word(4 * id + r, w));
      end
    end
    note($sformatf("%0d inactive records filled through the window", records));
  endtask

  // Rows of the records that a capture of this mode must leave alone.
  task automatic save_inactive(input abt_env env, input bit slow, input int echo_parts,
                               ref logic [31:0] saved[int][ROW_WORDS]);
    logic [31:0] words[ROW_WORDS];
    saved.delete();
    for (int id = 0; id < PAIR_RECORD; id++) begin
      if (record_active(slow, echo_parts, id)) continue;
      for (int r = 0; r < 4; r++) begin
        read_row(env, 4 * id + r, words);
        saved[4*id+r] = words;
      end
    end
  endtask

  // Header and records of the stored set against the mode in use. Active
  // records must carry their id, the header epoch and a good CRC, inactive
  // ones must read exactly what they held before.
  task automatic check_snapshot(input abt_env env, input bit slow, input int echo_parts,
                                ref logic [31:0] saved[int][ROW_WORDS], output bit ok);
    logic [31:0] words        [ROW_WORDS];
    row_t        rows         [        $];
    row_t        header;
    logic [47:0] trailer;
    logic [15:0] stored;
    logic [15:0] crc;
    int          epoch;
    int          bad_active;
    int          bad_inactive;
    int          active;
    read_row(env, HEADER_ROW, words);
    header = row_of(words);
    epoch = int'(header[31:16]);
    ok = header[79:64] == SNAP_MARK;
    check(ok, $sformatf("snapshot header mark 0x%04h", header[79:64]));
    check(header[61:58] == 4'(echo_parts), $sformatf(
          "snapshot header echo_parts %0d, %0d programmed", header[61:58], echo_parts));
    check(header[63] == slow, "snapshot header rate differs from the rate in use");
    check(header[62] == 1'b0, "snapshot header role is not master");
    check(header[57:52] == 6'(record_count(slow, echo_parts)), $sformatf(
          "snapshot header count %0d, %0d records expected",
          header[57:52],
          record_count(
              slow, echo_parts
          )
          ));
    stored = header[15:0];
    header[15:0] = '0;
    rows.delete();
    rows.push_back(header);
    crc = abt_top_corner_tests_pkg::crc_rows(rows);
    check(crc == stored, $sformatf("header CRC 0x%04h, computed 0x%04h", stored, crc));

    bad_active = 0;
    bad_inactive = 0;
    active = 0;
    for (int id = 0; id < NUM_RECORDS; id++) begin
      if (record_active(slow, echo_parts, id)) begin
        active++;
        rows.delete();
        for (int r = 0; r < 4; r++) begin
          read_row(env, 4 * id + r, words);
          rows.push_back(row_of(words));
        end
        for (int r = 0; r < 4; r++) trailer[47-12*r-:12] = rows[r][203:192];
        stored = trailer[15:0];
        rows[2][195:192] = '0;
        rows[3][203:192] = '0;
        crc = abt_top_corner_tests_pkg::crc_rows(rows);
        if (trailer[47:42] != 6'(id) || int'(trailer[31:16]) != epoch || crc != stored) begin
          bad_active++;
          if (bad_active <= 4) begin
            fail($sformatf(
                 "record %0d: id %0d, epoch %0d (header %0d), CRC 0x%04h, computed 0x%04h",
                 id,
                 trailer[47:42],
                 trailer[31:16],
                 epoch,
                 stored,
                 crc
                 ));
          end
        end
      end else begin
        for (int r = 0; r < 4; r++) begin
          if (!saved.exists(4 * id + r)) begin
            fail($sformatf("row %0d of inactive record %0d was not saved", 4 * id + r, id));
            continue;
          end
          read_row(env, 4 * id + r, words);
          for (int w = 0; w < ROW_WORDS; w++) begin
            if (words[w] !== saved[4*id+r][w]) begin
              bad_inactive++;
              if (bad_inactive <= 4) begin
                fail($sformatf(
                     "inactive record %0d row %0d word %0d reads 0x%08h, held 0x%08h",
                     id,
                     r,
                     w,
                     words[w],
                     saved[4*id+r][w]
                     ));
              end
            end
          end
        end
      end
    end
    note($sformatf(
         "snapshot at epoch %0d: %0d active records, %0d bad; inactive words changed: %0d",
         epoch,
         active,
         bad_active,
         bad_inactive
         ));
    ok = ok && bad_active == 0 && bad_inactive == 0;
  endtask

  // Capture on command, waiting for its interrupt.
  task automatic capture(input abt_env env, output bit ok);
    logic   [31:0] value;
    longint        limit;
    env.write(REG_IRQ_STATUS, 32'h1 << IRQ_CAPTURE_DONE);
    env.command(CMD_CAPTURE);
    limit = env.cycles + 120 * block_cycles;
    ok = 0;
    while (env.cycles < limit && !ok) begin
      env.symbols(BLOCK_LEN);
      env.read(REG_IRQ_STATUS, value);
      ok = value[IRQ_CAPTURE_DONE];
    end
    if (!ok) begin
      fail("capture command gave no CAPTURE_DONE in 120 blocks");
      return;
    end
    env.read_expect(REG_STATUS, 32'h1 << STATUS_SNAP_VALID, 32'h1 << STATUS_SNAP_VALID,
                    "STATUS.SNAP_VALID after a capture");
  endtask

  // LINK BRING-UP
  // Register defaults except MODE, on the 10 m cable.
  task automatic prepare(input abt_env env, input bit slow, input int echo_parts, output bit ok);
    int taps[NUM_PAIRS][THP_TAPS];
    block_cycles = slow ? 2 * BLOCK_LEN : BLOCK_LEN;
    ok = env.use_channel("short10m", slow ? "2g5" : "5g");
    if (!ok) return;
    env.start();
    env.reset_both();
    fill_inactive(env, slow, echo_parts);
    env.write(REG_MODE, (32'(echo_parts) << 8) | 32'(slow));
    env.write(REG_IRQ_ENABLE, 32'h7FF);
    for (int p = 0; p < NUM_PAIRS; p++) env.channel.post_cursors(p, taps[p]);
    env.write_shadow(taps);
    env.tx_check.taps = taps;
  endtask

  // From the start or proceed command through the block's own training, the
  // partner's, TIMING and EQ, to EXCHANGE.
  task automatic train(input abt_env env, input bit slow, ref real cancel[NUM_PAIRS],
                       output bit ok);
    abt_top_tests_pkg::link_config_t cfg;
    longint                          state_cycles;
    state_cycles = 4100 * block_cycles;
    cfg.rate = slow ? "2g5" : "5g";
    cfg.partner_train_blocks = 64;
    foreach (cancel[p]) cancel[p] = -999.0;
    abt_top_tests_pkg::master_training(env, cfg, state_cycles, cancel, ok);
    if (ok) env.wait_state(ST_EQ, state_cycles, ok);
    if (ok) abt_top_tests_pkg::equalizer_training(env, state_cycles, ok);
  endtask

  // EXCHANGE: the partner takes the exported taps, the pairs are deskewed from
  // the PAM2 decisions and both directions switch to precoding.
  task automatic exchange(input abt_env env, output bit ok);
    int            dfe            [NUM_PAIRS] [THP_TAPS];
    int            lags           [NUM_PAIRS];
    int            max_lag;
    logic   [31:0] deskew;
    longint        first_precoded;
    env.read_dfe(dfe);
    env.partner.taps = dfe;
    env.command(CMD_THP_COMMIT);
    ok = env.sink.align(256, 2047, lags);
    if (!ok) return;
    max_lag = 0;
    foreach (lags[p]) if (lags[p] > max_lag) max_lag = lags[p];
    deskew = '0;
    foreach (lags[p]) deskew[8*p+:5] = 5'(max_lag - lags[p]);
    env.write(REG_DESKEW, deskew);
    env.symbols(512);
    env.source.switch_at = env.source.count + 64;
    first_precoded = env.partner.count + 1024;
    if (first_precoded + max_lag - PRECODE_LEAD < env.sink.count + 64)
      first_precoded = env.sink.count + 64 + PRECODE_LEAD - max_lag;
    env.partner.data_from = first_precoded;
    env.sink.common_lag = max_lag;
    env.sink.announce_at = first_precoded + max_lag - PRECODE_LEAD;
    env.sink.check_valid_only = 1;
    env.sink.check_from = first_precoded + max_lag;
    note($sformatf(
         "RX lags %0d %0d %0d %0d, DESKEW 0x%08h", lags[0], lags[1], lags[2], lags[3], deskew));
    env.wait_state(ST_DATA, 4100 * block_cycles, ok);
  endtask

  // Short-term MSE of every pair, the mean of eight reads one block apart.
  task automatic mean_mse(input abt_env env, output real mse[NUM_PAIRS]);
    logic [31:0] value;
    foreach (mse[p]) mse[p] = 0.0;
    repeat (8) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        env.read(REG_PAIR + 16'(16 * p), value);
        mse[p] += real'(value[15:0]) / 65536.0 / 8.0;
      end
      env.symbols(BLOCK_LEN);
    end
  endtask

  // DATA run with the symbol check on, and cancellation at its end. The
  // plant's DAC history is copied twice on the way, so that the echo left
  // beyond the active taps can be rebuilt over the measurement window.
  task automatic data_run(input abt_env env, input bit slow, input int echo_parts,
                          input longint count, ref real cancel[NUM_PAIRS], ref real snr[NUM_PAIRS],
                          ref real bound[NUM_PAIRS]);
    int     codes [NUM_PAIRS][longint];
    longint ended;
    env.symbols(count / 2);
    env.sink.snr_on = 1;
    env.symbols(count - count / 2 - DAC_HIST / 2);
    copy_codes(env, codes);
    env.symbols(DAC_HIST / 2);
    copy_codes(env, codes);
    env.sink.snr_on = 0;
    ended = env.frontend.count;
    env.symbols(1100);
    foreach (cancel[p]) cancel[p] = -999.0;
    foreach (bound[p]) bound[p] = -999.0;
    if (env.frontend.save_window(ended, 1024, 1023)) begin
      abt_top_tests_pkg::measure_saved(env, "in DATA", cancel);
      window_bound(env, codes, ended, 1024, BLOCK_LEN * active_echo(slow, echo_parts), bound);
    end
    foreach (snr[p]) snr[p] = env.sink.snr_db(p);
  endtask

  task automatic copy_codes(input abt_env env, ref int codes[NUM_PAIRS][longint]);
    longint newest;
    newest = env.plant.local_count - 1;
    for (longint n = newest - DAC_HIST + 1; n <= newest; n++) begin
      for (int p = 0; p < NUM_PAIRS; p++) codes[p][n] = env.plant.dac_hist[p][n%DAC_HIST];
    end
  endtask

  // Highest cancellation that the window allows with the echo taps from
  // taps_kept on left in the signal. The measurement removes the window mean,
  // and so does this. The rebuilt echo and NEXT must match the plant's record
  // sample for sample, which proves the copy aligned.
  task automatic window_bound(input abt_env env, ref int codes[NUM_PAIRS][longint],
                              input longint ended, input int window, input int taps_kept,
                              ref real bound[NUM_PAIRS]);
    abt_channel ch;
    real        tail       [];
    real        power;
    real        mean;
    real        left;
    longint     full;
    longint     part;
    longint     n;
    int         source;
    int         mismatches;
    ch = env.channel;
    tail = new[window];
    mismatches = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      power = 0.0;
      mean  = 0.0;
      for (int i = 0; i < window; i++) begin
        n = ended - window + i;
        full = 0;
        part = 0;
        for (int k = 0; k < ch.echo_taps; k++) begin
          if (!codes[p].exists(n - k)) begin
            fail($sformatf("DAC code %0d of pair %0d was not copied", n - k, p));
            return;
          end
          full += longint'(ch.echo[p][k]) * codes[p][n-k];
          if (k >= taps_kept) part += longint'(ch.echo[p][k]) * codes[p][n-k];
        end
        for (int s = 0; s < NUM_PAIRS - 1; s++) begin
          source = (s < p) ? s : s + 1;
          for (int k = 0; k < ch.next_taps; k++)
          full += longint'(ch.next[p][s][k]) * codes[source][n-k];
        end
        if (real'(full) / 65536.0 != env.frontend.crosstalk_log[p][n%RECORD_LEN]) mismatches++;
        tail[i] = real'(part) / 65536.0;
        power += (real'(full) / 65536.0) ** 2;
        mean += tail[i] / real'(window);
      end
      left = 0.0;
      for (int i = 0; i < window; i++) left += (tail[i] - mean) ** 2;
      bound[p] = (left == 0.0) ? 999.0 : db10(power / left);
    end
    if (mismatches != 0)
      fail($sformatf("rebuilt echo and NEXT differ from the plant in %0d samples", mismatches));
    note($sformatf(
         "echo beyond %0d taps allows at most %0.1f %0.1f %0.1f %0.1f dB in this window",
         taps_kept,
         bound[0],
         bound[1],
         bound[2],
         bound[3]
         ));
  endtask

  task automatic check_cancellation(string where, real cancel[NUM_PAIRS], real bound[NUM_PAIRS],
                                    bit check_target);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (check_target && cancel[p] < MIN_CANCEL_DB) begin
        fail($sformatf(
             "pair %0d: cancellation %0.1f dB %s, target %0.1f dB",
             p,
             cancel[p],
             where,
             MIN_CANCEL_DB
             ));
      end
      if (cancel[p] > bound[p] + BOUND_SLACK_DB) begin
        fail($sformatf(
             "pair %0d: cancellation %0.1f dB %s exceeds the %0.1f dB that the active echo taps allow",
             p,
             cancel[p],
             where,
             bound[p]
             ));
      end
    end
  endtask

  function automatic void report_bounds(abt_env env, bit slow, int echo_parts);
    real bound[NUM_PAIRS];
    foreach (bound[p])
    bound[p] = truncation_bound_db(env.channel, p, BLOCK_LEN * active_echo(slow, echo_parts));
    note($sformatf(
         "echo beyond %0d active partitions limits cancellation to %0.1f %0.1f %0.1f %0.1f dB",
         active_echo(
             slow, echo_parts
         ),
         bound[0],
         bound[1],
         bound[2],
         bound[3]
         ));
  endfunction

  // LINK, CAPTURE AND FAST RETRAIN WITH FEWER PARTITIONS
  task automatic parts_link(abt_env env);
    logic        [31:0] saved          [int]       [ROW_WORDS];
    logic        [31:0] value;
    real                cancel_next    [NUM_PAIRS];
    real                cancel_data    [NUM_PAIRS];
    real                bound          [NUM_PAIRS];
    real                snr            [NUM_PAIRS];
    real                mse_before     [NUM_PAIRS];
    real                mse_after      [NUM_PAIRS];
    longint             errors_before  [NUM_PAIRS];
    longint             checked_before [NUM_PAIRS];
    longint             errors_early   [NUM_PAIRS];
    real                cancel_restored[NUM_PAIRS];
    longint             ended;
    longint             total;
    int                 first_error;
    int                 last_error;
    longint             data_symbols;
    longint             request;
    longint             latency;
    int unsigned        restores;
    int unsigned        datas;
    int                 echo_parts;
    bit                 slow;
    bit                 below_cable;
    bit                 ok;
    watchdog_limit = longint'(arg_int("watchdog", 3_000_000));
    slow = arg_string("rate", "5g") != "5g";

    // A count below what the cable needs cannot meet the cancellation target,
    // so such a run checks the measured figure against the truncation bound only.
    below_cable = arg_int("below_cable", 0) != 0;
    echo_parts = arg_int("parts", 7);
    data_symbols = longint'(arg_int("data_symbols", 12000));
    prepare(env, slow, echo_parts, ok);
    if (!ok) return;
    report_bounds(env, slow, echo_parts);
    save_inactive(env, slow, echo_parts, saved);

    // TRAINING TO DATA
    env.command(CMD_START);
    train(env, slow, cancel_next, ok);
    if (ok) exchange(env, ok);
    if (!ok) return;
    env.read_expect(REG_STATUS, 32'h0000_0009 | (32'(echo_parts) << 8) | (32'(slow) << 4),
                    32'h0000_0F3F, "STATUS in DATA");
    env.symbols(16 * BLOCK_LEN);
    check(env.line_vif.rx_valid === 1'b1, "pcs_rx_valid_o low 16 blocks into DATA");

    // DATA
    data_run(env, slow, echo_parts, data_symbols, cancel_data, snr, bound);
    check(env.line_vif.link_state == ST_DATA, "link left DATA during the data run");
    check_cancellation("in DATA", cancel_data, bound, !below_cable);
    foreach (errors_before[p]) begin
      errors_before[p]  = env.sink.errors[p];
      checked_before[p] = env.sink.checked[p];
      if (env.sink.checked[p] < data_symbols)
        fail(
            $sformatf(
            "pair %0d: %0d data symbols checked, %0d expected", p, env.sink.checked[p], data_symbols
            ));
      if (env.sink.errors[p] != 0)
        fail($sformatf("pair %0d: %0d symbol errors in DATA", p, env.sink.errors[p]));
    end

    // CAPTURE
    capture(env, ok);
    if (ok) check_snapshot(env, slow, echo_parts, saved, ok);
    if (!ok) return;

    // FAST RETRAIN
    env.symbols(8 * BLOCK_LEN);
    mean_mse(env, mse_before);
    env.write(REG_IRQ_STATUS, 32'h7FF);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = env.cycles + 8 + longint'(rand_range(block_cycles - 1));
    env.retrain_cycle = request;
    abt_top_corner_tests_pkg::wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
    if (ok) abt_top_corner_tests_pkg::wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) return;
    latency = env.state_since - request;
    if (!slow)
      check(latency <= RESTORE_LIMIT, $sformatf(
            "restore took %0d cycles from request to DATA, limit %0d", latency, RESTORE_LIMIT));

    // symbol by symbol, to place any errors after the refill
    first_error = -1;
    last_error  = -1;
    for (int i = 0; i < RECOVERY_SYMBOLS - 8 * BLOCK_LEN; i++) begin
      total = 0;
      foreach (errors_before[p]) total += env.sink.errors[p];
      env.symbols(1);
      foreach (errors_before[p]) total -= env.sink.errors[p];
      if (total != 0) begin
        if (first_error < 0) first_error = i;
        last_error = i;
      end
    end
    mean_mse(env, mse_after);
    foreach (errors_early[p]) errors_early[p] = env.sink.errors[p] - errors_before[p];
    ended = env.frontend.count;
    env.symbols(1100);
    foreach (cancel_restored[p]) cancel_restored[p] = -999.0;
    if (env.frontend.save_window(ended, 1024, 1023))
      abt_top_tests_pkg::measure_saved(env, "after the restore", cancel_restored);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (db10(mse_after[p] / mse_before[p]) > MSE_RECOVERY_DB) begin
        fail($sformatf(
             "pair %0d: MSE %0.1f dB 4,096 symbols after the restore, %0.1f dB before",
             p,
             db10(
                 mse_after[p]
             ),
             db10(
                 mse_before[p]
             )
             ));
      end
    end

    // the post-restore check passes and the link keeps its count
    env.symbols(140 * BLOCK_LEN);
    env.read(REG_IRQ_STATUS, value);
    check(value[IRQ_RESTORE_DONE], "no RESTORE_DONE after the retrain");
    check(!value[IRQ_RESTORE_REFUSED] && !value[IRQ_FALLBACK] && !value[IRQ_MSE_CHECK_FAIL],
          $sformatf("IRQ_STATUS 0x%03h after the restore", value[NUM_IRQ-1:0]));
    env.read_expect(REG_STATUS, 32'h0000_0009 | (32'(echo_parts) << 8) | (32'(slow) << 4),
                    32'h0000_0F3F, "STATUS after the restore");
    foreach (errors_before[p]) begin
      if (env.sink.checked[p] <= checked_before[p])
        fail($sformatf("pair %0d: no data symbol checked after the restore", p));
      if (env.sink.errors[p] != errors_before[p])
        fail($sformatf(
             "pair %0d: %0d symbol errors after the restore",
             p,
             env.sink.errors[p] - errors_before[p]
             ));
    end

    $display("RESULTS of parts_link, %s, ECHO_PARTS %0d (%0d active partitions)",
             slow ? "2.5G" : "5G", echo_parts, active_echo(slow, echo_parts));
    $display("  cancellation at the end of NEXT: %0.1f %0.1f %0.1f %0.1f dB", cancel_next[0],
             cancel_next[1], cancel_next[2], cancel_next[3]);
    $display("  cancellation in DATA:            %0.1f %0.1f %0.1f %0.1f dB", cancel_data[0],
             cancel_data[1], cancel_data[2], cancel_data[3]);
    $display("  bound from the inactive echo:    %0.1f %0.1f %0.1f %0.1f dB", bound[0], bound[1],
             bound[2], bound[3]);
    $display("  slicer SNR in DATA:              %0.1f %0.1f %0.1f %0.1f dB", snr[0], snr[1],
             snr[2], snr[3]);
    $display("  symbol errors in DATA:           %0d %0d %0d %0d of %0d", errors_before[0],
             errors_before[1], errors_before[2], errors_before[3], checked_before[0]);
    $display("  request to DATA:                 %0d cycles", latency);
    $display(
        "  symbol errors after the restore: %0d %0d %0d %0d, of them %0d %0d %0d %0d in the first 4,096 symbols",
        env.sink.errors[0] - errors_before[0], env.sink.errors[1] - errors_before[1],
        env.sink.errors[2] - errors_before[2], env.sink.errors[3] - errors_before[3],
        errors_early[0], errors_early[1], errors_early[2], errors_early[3]);
    $display("  symbols after DATA entry with errors: %0d to %0d", first_error, last_error);
    $display("  cancellation after the restore:  %0.1f %0.1f %0.1f %0.1f dB", cancel_restored[0],
             cancel_restored[1], cancel_restored[2], cancel_restored[3]);
    $display(
        "  MSE before and 4,096 symbols after the restore: %0.1f/%0.1f %0.1f/%0.1f %0.1f/%0.1f %0.1f/%0.1f dB",
        db10(mse_before[0]), db10(mse_after[0]), db10(mse_before[1]), db10(mse_after[1]), db10(
        mse_before[2]), db10(mse_after[2]), db10(mse_before[3]), db10(mse_after[3]));
  endtask

  // PARTITION COUNT CHANGED BEFORE A FAST RETRAIN
  task automatic parts_change(abt_env env);
    logic        [31:0] saved         [int]       [ROW_WORDS];
    logic        [31:0] value;
    real                cancel        [NUM_PAIRS];
    real                snr           [NUM_PAIRS];
    real                bound         [NUM_PAIRS];
    longint             restore_entry;
    longint             request;
    int unsigned        restores;
    int unsigned        datas;
    int                 old_parts;
    int                 new_parts;
    bit                 ok;
    watchdog_limit = longint'(arg_int("watchdog", 3_000_000));
    old_parts = arg_int("parts", 7);
    new_parts = arg_int("new_parts", 5);
    prepare(env, 1'b0, old_parts, ok);
    if (!ok) return;
    save_inactive(env, 1'b0, old_parts, saved);
    env.command(CMD_START);
    train(env, 1'b0, cancel, ok);
    if (ok) exchange(env, ok);
    if (!ok) return;
    env.symbols(16 * BLOCK_LEN);
    capture(env, ok);
    if (ok) check_snapshot(env, 1'b0, old_parts, saved, ok);
    if (!ok) return;

    // the records that the new count leaves out keep the first capture
    save_inactive(env, 1'b0, new_parts, saved);

    // the write waits for the next request
    env.write(REG_MODE, 32'(new_parts) << 8);
    env.symbols(8 * BLOCK_LEN);
    env.read_expect(REG_STATUS, 32'h0000_0009 | (32'(old_parts) << 8), 32'h0000_0F3F,
                    "STATUS after MODE.ECHO_PARTS was written in DATA");
    env.write(REG_IRQ_STATUS, 32'h7FF);

    // one block in RESTORE, refused, then full training in the new count
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = env.cycles + 8 + longint'(rand_range(block_cycles - 1));
    env.retrain_cycle = request;
    abt_top_corner_tests_pkg::wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
    if (!ok) return;
    restore_entry = env.state_since;
    abt_top_corner_tests_pkg::wait_fallback(env, 40 * block_cycles, ok);
    if (!ok) return;
    check(env.state_since - restore_entry == block_cycles, $sformatf(
          "%0d cycles in RESTORE with a changed partition count, one block expected",
          env.state_since - restore_entry
          ));
    check(env.entries[ST_DATA] == datas, "DATA entered with a snapshot of the old count");
    abt_top_corner_tests_pkg::check_fallback_state(env);
    env.read(REG_IRQ_STATUS, value);
    check(value[IRQ_RESTORE_REFUSED] && value[IRQ_FALLBACK], $sformatf(
          "IRQ_STATUS 0x%03h, RESTORE_REFUSED and FALLBACK expected", value[NUM_IRQ-1:0]));
    check(!value[IRQ_RESTORE_DONE] && !value[IRQ_DATA_UP], $sformatf(
          "IRQ_STATUS 0x%03h, no RESTORE_DONE or DATA_UP expected", value[NUM_IRQ-1:0]));
    note($sformatf("refused %0d cycles after the request", env.state_since - request));

    abt_top_corner_tests_pkg::quiet_partner(env);
    env.sink.check_from = -1;
    env.write(REG_DESKEW, '0);
    env.symbols(8 * BLOCK_LEN);
    env.command(CMD_PROCEED);
    train(env, 1'b0, cancel, ok);
    if (ok) exchange(env, ok);
    if (!ok) return;
    env.read_expect(REG_STATUS, 32'h0000_0009 | (32'(new_parts) << 8), 32'h0000_0F3F,
                    "STATUS in DATA after training in the new count");
    data_run(env, 1'b0, new_parts, 8000, cancel, snr, bound);
    check_cancellation("in DATA after the change", cancel, bound, 1'b0);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (env.sink.errors[p] != 0)
        fail($sformatf("pair %0d: %0d symbol errors", p, env.sink.errors[p]));
    end
    capture(env, ok);
    if (ok) check_snapshot(env, 1'b0, new_parts, saved, ok);
    $display("RESULTS of parts_change, ECHO_PARTS %0d to %0d", old_parts, new_parts);
    $display("  cancellation in DATA in the new count: %0.1f %0.1f %0.1f %0.1f dB", cancel[0],
             cancel[1], cancel[2], cancel[3]);
    $display("  bound from the inactive echo:          %0.1f %0.1f %0.1f %0.1f dB", bound[0],
             bound[1], bound[2], bound[3]);
  endtask

endpackage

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
  localparam int RESTORE_LIMIT_2G5 = 1600;  // cycles from request to pcs_rx_valid_o at 2.5G
  localparam int RECOVERY_SYMBOLS = 4096;  // MSE back within 1 dB after a restore
  localparam real MIN_CANCEL_DB = 50.0;
  localparam real MSE_RECOVERY_DB = 1.0;
  localparam string MODEL_CHANNEL = "short10m";  // channel of every partition link
  localparam int CODE_COPY = 512;  // symbols between copies of the plant's DAC history
  localparam longint NO_SYMBOLS[NUM_PAIRS] = '{default: 0};  // counts at the start of a link

  // A pair cannot cancel the echo that lies beyond its active taps. The bound
  // is rebuilt on the measured window itself, and the slack covers the
  // correlation of the other residual with that echo over one window.
  localparam real BOUND_SLACK_DB = 2.0;

  // An inactive partition adds nothing to the estimate, so the echo and NEXT
  // left after cancellation must still hold the plant's own taps at its lags.
  // The fit over FIT_WINDOW symbols has a noise that the lags past the span of
  // the canceller show. A fit may miss the plant by twice that noise plus a
  // quarter of the plant's energy at those lags, so an inactive partition that
  // holds more than half of the taps it would learn fails.
  localparam int FIT_WINDOW = 4096;
  localparam real FIT_NOISE_FACTOR = 2.0;
  localparam real FIT_TAIL_SHARE = 0.25;

  typedef logic [203:0] row_t;

  // Residual fit of one pair over the lags of its inactive partitions
  typedef struct {
    int  lags;
    real miss;   // sum of (fit - plant tap)^2
    real tail;   // sum of plant tap^2
    real noise;  // sum of (fit - plant tap)^2 past the span, scaled to the same lags
    real total;  // echo and NEXT energy of the pair
  } fit_t;

  int block_cycles = 64;
  int tx_codes[NUM_PAIRS][longint];  // DAC codes by local sample index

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

  // Lags that the echo partitions span, all of them active or not
  function automatic int echo_span(bit slow);
    return BLOCK_LEN * (slow ? NUM_ECHO_PARTS / 2 : NUM_ECHO_PARTS);
  endfunction

  // PLANT RESPONSES
  function automatic real plant_tap(abt_channel ch, int pair, int source, int k);
    int s;
    if (source == pair) return (k < ch.echo_taps) ? real'(ch.echo[pair][k]) / 65536.0 : 0.0;
    s = (source < pair) ? source : source - 1;
    return (k < ch.next_taps) ? real'(ch.next[pair][s][k]) / 65536.0 : 0.0;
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

  // A count suits the cable when the echo beyond its active taps leaves every
  // pair above the cancellation target. Only such a count is held to it.
  function automatic bit suits_cable(abt_env env, bit slow, int echo_parts);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (truncation_bound_db(
              env.channel, p, BLOCK_LEN * active_echo(slow, echo_parts)
          ) < MIN_CANCEL_DB)
        return 0;
    end
    return 1;
  endfunction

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

  // Capture command, with the cycle by which the capture must have run
  task automatic command_capture(input abt_env env, output longint limit);
    env.write(REG_IRQ_STATUS, 32'h1 << IRQ_CAPTURE_DONE);
    env.command(CMD_CAPTURE);
    limit = env.cycles + 120 * block_cycles;
  endtask

  // Capture on command, waiting for its interrupt.
  task automatic capture(input abt_env env, output bit ok);
    logic   [31:0] value;
    longint        limit;
    command_capture(env, limit);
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

  // Capture on command, returning once it runs, so that a request placed
  // now comes after its boundary.
  task automatic start_capture(input abt_env env, output bit ok);
    logic   [31:0] value;
    longint        limit;
    command_capture(env, limit);
    ok = 0;
    while (!ok && env.cycles < limit) begin
      env.status(value);
      ok = value[STATUS_SNAP_BUSY];
    end
    if (!ok) fail("no capture started within 120 blocks of the capture command");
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
  task automatic exchange(input abt_env env, ref int dfe[NUM_PAIRS][THP_TAPS], output bit ok);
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

  // From a start or proceed command to DATA. A failed bring-up closes the dump.
  task automatic train_to_data(input abt_env env, input bit slow, input int command,
                               ref real cancel[NUM_PAIRS], ref int dfe[NUM_PAIRS][THP_TAPS],
                               input int fd, output bit ok);
    env.command(command);
    train(env, slow, cancel, ok);
    if (ok) exchange(env, dfe, ok);
    if (!ok) abt_top_tests_pkg::finish_dump(env, fd);
  endtask

  // STATUS of a link that runs with echo_parts partitions, whatever its snapshot
  task automatic expect_link_status(abt_env env, bit slow, int echo_parts, string what);
    env.read_expect(REG_STATUS, 32'h0000_0009 | (32'(echo_parts) << 8) | (32'(slow) << 4),
                    32'h0000_0F3F, what);
  endtask

  // Fast retrain request at cycle request, waiting for RESTORE.
  task automatic request_retrain(input abt_env env, input longint request,
                                 input int unsigned restores, output bit ok);
    env.retrain_cycle = request;
    abt_top_corner_tests_pkg::wait_entry(env, ST_RESTORE, restores, 3 * block_cycles, ok);
  endtask

  // Symbols checked and symbol errors of every pair since the counts given
  function automatic void check_symbols(abt_env env, string where,
                                        longint checked_before[NUM_PAIRS],
                                        longint errors_before[NUM_PAIRS], longint min_checked);
    foreach (errors_before[p]) begin
      if (env.sink.checked[p] - checked_before[p] < min_checked)
        fail($sformatf(
             "pair %0d: %0d data symbols checked %s, %0d expected",
             p,
             env.sink.checked[p] - checked_before[p],
             where,
             min_checked
             ));
      if (env.sink.errors[p] != errors_before[p])
        fail($sformatf(
             "pair %0d: %0d symbol errors %s", p, env.sink.errors[p] - errors_before[p], where));
    end
  endfunction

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

  // DAC CODES
  // The plant keeps only the last DAC_HIST codes, so a test copies them as it
  // goes wherever a window needs more.
  task automatic copy_codes(abt_env env);
    longint newest;
    newest = env.plant.local_count - 1;
    for (longint n = newest - DAC_HIST + 1; n <= newest; n++) begin
      if (n < 0) continue;
      for (int p = 0; p < NUM_PAIRS; p++) tx_codes[p][n] = env.plant.dac_hist[p][n%DAC_HIST];
    end
  endtask

  task automatic symbols_copying(abt_env env, longint count);
    longint target;
    target = env.frontend.count + count;
    while (env.frontend.count < target) begin
      if (target - env.frontend.count > CODE_COPY) env.symbols(CODE_COPY);
      else env.symbols(target - env.frontend.count);
      copy_codes(env);
    end
  endtask

  function automatic void forget_codes();
    foreach (tx_codes[p]) tx_codes[p].delete();
  endfunction

  // MEASUREMENT WINDOWS
  // DATA run with the symbol check on, then the measurements at its end.
  task automatic data_run(input abt_env env, input bit slow, input int echo_parts,
                          input longint count, ref real cancel[NUM_PAIRS], ref real snr[NUM_PAIRS],
                          ref real bound[NUM_PAIRS], ref fit_t fit[NUM_PAIRS],
                          ref longint snr_lines[2]);
    forget_codes();
    symbols_copying(env, count / 2);
    env.sink.snr_on = 1;
    snr_lines[0] = abt_top_tests_pkg::dump_line(env);
    symbols_copying(env, count - count / 2);
    env.sink.snr_on = 0;
    snr_lines[1] = abt_top_tests_pkg::dump_line(env);
    measure_window(env, slow, echo_parts, "in DATA", cancel, bound, fit);
    foreach (snr[p]) snr[p] = env.sink.snr_db(p);
  endtask

  // Cancellation over the 1,024 symbols before now, the bound that the echo
  // beyond the active taps sets in the same window, and the residual fit at
  // the inactive lags over the FIT_WINDOW symbols before now.
  task automatic measure_window(input abt_env env, input bit slow, input int echo_parts,
                                input string where, ref real cancel[NUM_PAIRS],
                                ref real bound[NUM_PAIRS], ref fit_t fit[NUM_PAIRS]);
    longint ended;
    int     lag;
    ended = env.frontend.count;
    env.symbols(1100);
    foreach (cancel[p]) cancel[p] = -999.0;
    foreach (bound[p]) bound[p] = -999.0;
    foreach (fit[p]) fit[p] = '{default: 0};
    if (!env.frontend.save_window(ended, 1024, 1023)) return;
    abt_top_tests_pkg::measure_saved(env, where, cancel);
    window_bound(env, ended, 1024, BLOCK_LEN * active_echo(slow, echo_parts), bound);
    lag = env.frontend.find_lag(ended, 1024, 1023);
    if (lag < 0) begin
      fail($sformatf("no lag of the cancelled signal found %s", where));
      return;
    end
    residual_fit(env, slow, echo_parts, ended, lag, fit);
    report_fit(where, fit);
  endtask

  // Highest cancellation that the window allows with the echo taps from
  // taps_kept on left in the signal. The measurement removes the window mean,
  // and so does this. The rebuilt echo and NEXT must match the plant's record
  // sample for sample, which proves the copy aligned.
  task automatic window_bound(input abt_env env, input longint ended, input int window,
                              input int taps_kept, ref real bound[NUM_PAIRS]);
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
          if (!tx_codes[p].exists(n - k)) begin
            fail($sformatf("DAC code %0d of pair %0d was not copied", n - k, p));
            return;
          end
          full += longint'(ch.echo[p][k]) * tx_codes[p][n-k];
          if (k >= taps_kept) part += longint'(ch.echo[p][k]) * tx_codes[p][n-k];
        end
        for (int s = 0; s < NUM_PAIRS - 1; s++) begin
          source = (s < p) ? s : s + 1;
          for (int k = 0; k < ch.next_taps; k++)
          full += longint'(ch.next[p][s][k]) * tx_codes[source][n-k];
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

  // INACTIVE PARTITIONS SEEN IN THE RESIDUAL
  // Tap at lag k of the residual echo and NEXT on one TX pair's codes. TX codes
  // in DATA are precoded and close to white, so a correlation does.
  function automatic real fit_lag(ref real residual[], ref int codes[], input int reach,
                                  input int k);
    real correlation;
    real power;
    int  x;
    correlation = 0.0;
    power = 0.0;
    for (int i = 0; i < residual.size(); i++) begin
      x = codes[i+reach-k];
      correlation += residual[i] * real'(x);
      power += real'(x * x);
    end
    return (power == 0.0) ? 0.0 : correlation / power;
  endfunction

  // Sum of (fit - plant tap)^2, and of plant tap^2, over lags [first, last).
  function automatic void fit_span(
      input abt_channel ch, input int pair, input int source, ref real residual[], ref int codes[],
      input int reach, input int first, input int last, output real miss, output real tail);
    real tap;
    real error;
    miss = 0.0;
    tail = 0.0;
    for (int k = first; k < last; k++) begin
      tap   = plant_tap(ch, pair, source, k);
      error = fit_lag(residual, codes, reach, k) - tap;
      miss += error * error;
      tail += tap * tap;
    end
  endfunction

  // The residual is the cancelled signal less the plant's through signal and
  // noise, so it holds only what the canceller leaves of the echo and NEXT.
  // Echo lags from the active taps to the span are inactive at either rate,
  // and at 2.5G so are NEXT lags 64 to 127 of every other pair. The next
  // BLOCK_LEN lags past each span give the noise of the fit.
  task automatic residual_fit(input abt_env env, input bit slow, input int echo_parts,
                              input longint ended, input int lag, ref fit_t fit[NUM_PAIRS]);
    abt_channel ch;
    real        residual[];
    int         codes   [NUM_PAIRS][];
    longint     first;
    longint     oldest;
    longint     n;
    int         reach;
    int         kept;
    int         span;
    real        mean;
    real        miss;
    real        tail;
    real        tap;
    ch = env.channel;
    span = echo_span(slow);
    kept = BLOCK_LEN * active_echo(slow, echo_parts);
    reach = span + BLOCK_LEN;
    first = ended - FIT_WINDOW;
    oldest = first - reach;
    if (!env.frontend.in_records(first, ended + lag)) begin
      fail("residual fit window is outside the records");
      return;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      codes[p] = new[FIT_WINDOW + reach];
      for (int i = 0; i < FIT_WINDOW + reach; i++) begin
        n = oldest + i;
        if (!tx_codes[p].exists(n)) begin
          fail($sformatf("DAC code %0d of pair %0d was not copied for the residual fit", n, p));
          return;
        end
        codes[p][i] = tx_codes[p][n];
      end
    end
    residual = new[FIT_WINDOW];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      mean = 0.0;
      for (int i = 0; i < FIT_WINDOW; i++) begin
        n = first + i;
        residual[i] = env.frontend.cancelled_log[p][(n+lag)%RECORD_LEN]
            - env.frontend.rest_log[p][n%RECORD_LEN];
        mean += residual[i] / real'(FIT_WINDOW);
      end
      foreach (residual[i]) residual[i] -= mean;

      fit[p] = '{default: 0};
      for (int source = 0; source < NUM_PAIRS; source++) begin
        for (int k = 0; k < reach; k++) begin
          tap = plant_tap(ch, p, source, k);
          fit[p].total += tap * tap;
        end
      end
      if (kept < span) begin
        fit_span(ch, p, p, residual, codes[p], reach, kept, span, miss, tail);
        fit[p].lags += span - kept;
        fit[p].miss += miss;
        fit[p].tail += tail;
        fit_span(ch, p, p, residual, codes[p], reach, span, span + BLOCK_LEN, miss, tail);
        fit[p].noise += miss * real'(span - kept) / real'(BLOCK_LEN);
      end
      if (slow) begin
        for (int source = 0; source < NUM_PAIRS; source++) begin
          if (source == p) continue;
          fit_span(ch, p, source, residual, codes[source], reach, BLOCK_LEN, 2 * BLOCK_LEN, miss,
                   tail);
          fit[p].lags += BLOCK_LEN;
          fit[p].miss += miss;
          fit[p].tail += tail;
          fit_span(ch, p, source, residual, codes[source], reach, 2 * BLOCK_LEN, 3 * BLOCK_LEN,
                   miss, tail);
          fit[p].noise += miss;
        end
      end
    end
  endtask

  function automatic void report_fit(string where, fit_t fit[NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (fit[p].lags == 0) begin
        note($sformatf("pair %0d: no inactive lag to fit %s", p, where));
        continue;
      end
      note($sformatf(
           "pair %0d %s, %0d inactive lags: fit misses the plant by %0.1f dB, plant taps %0.1f dB, fit noise %0.1f dB, of the echo and NEXT",
           p,
           where,
           fit[p].lags,
           db10(
               fit[p].miss / fit[p].total
           ),
           db10(
               fit[p].tail / fit[p].total
           ),
           db10(
               fit[p].noise / fit[p].total
           )
           ));
    end
  endfunction

  function automatic void check_fit(string where, fit_t fit[NUM_PAIRS]);
    real allowed;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (fit[p].lags == 0) continue;
      allowed = FIT_NOISE_FACTOR * fit[p].noise + FIT_TAIL_SHARE * fit[p].tail;
      if (fit[p].total == 0.0 || fit[p].miss > allowed) begin
        fail($sformatf(
             "pair %0d: residual %s misses the plant at the inactive lags by %0.1f dB, allowed %0.1f dB",
             p,
             where,
             db10(
                 fit[p].miss / fit[p].total
             ),
             db10(
                 allowed / fit[p].total
             )
             ));
      end
    end
  endfunction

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

  // MODEL OF THE SAME ALGORITHM
  // One dump line per converter strobe from the first block out of IDLE, as
  // the link tests write it.
  task automatic open_dump(input abt_env env, output int fd);
    string dump;
    void'($system({"mkdir -p ", env.out_dir}));
    dump = {env.out_dir, "/link_dump.txt"};
    fd   = $fopen(dump, "w");
    if (fd == 0) begin
      fail({"cannot write ", dump});
      return;
    end
    $fwrite(fd, "# state adc0..3 dac0..3 soft0..3 code0..3 cursor0..3\n");
    env.frontend.dump_fd = fd;
    env.frontend.dump_armed = 1;
  endtask

  // The link tests' settings file carries the reset count of echo partitions.
  task automatic set_meta_parts(input string path, input int echo_parts, output bit ok);
    string text;
    string key;
    int    at;
    int    fd;
    key  = "\"echo_parts\": 8,";
    text = read_text(path);
    at   = find_text(text, key);
    ok   = at > 0 && find_text(text, key, at + 1) < 0;
    if (!ok) begin
      fail({"no single echo_parts entry in ", path});
      return;
    end
    text = {
      text.substr(0, at - 1),
      $sformatf("\"echo_parts\": %0d,", echo_parts),
      text.substr(at + key.len(), text.len() - 1)
    };
    fd = $fopen(path, "w");
    ok = fd != 0;
    if (!ok) begin
      fail({"cannot write ", path});
      return;
    end
    $fwrite(fd, "%s", text);
    $fclose(fd);
  endtask

  // Replays the dump through the model, started from the block's state at the
  // capture, with the programmed partitions, and compares every pair's slicer
  // SNR over the testbench's own window.
  task automatic compare_model(
      input abt_env env, input bit slow, input int echo_parts, input int dfe[NUM_PAIRS][THP_TAPS],
      input abt_top_tests_pkg::model_state_t entry, input longint snr_lines[2],
      ref real model_snr[NUM_PAIRS], ref real formats_snr[NUM_PAIRS], output bit ok);
    abt_top_tests_pkg::link_config_t        cfg;
    logic                            [31:0] gears      [NUM_GEARS];
    logic                            [31:0] agc_target;
    logic                            [31:0] limit;
    logic                            [31:0] value;
    real                                    values     [        $];
    real                                    formats    [        $];
    string                                  meta;
    string                                  report;
    foreach (model_snr[p]) model_snr[p] = -999.0;
    foreach (formats_snr[p]) formats_snr[p] = -999.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      env.read(REG_PAIR + 16'(16 * p + 12), value);
      if (value[AGC_W-1:0] != AGC_W'(entry.agc[p])) begin
        fail($sformatf(
             "pair %0d: AGC gain 0x%03h in the register, 0x%03h in the snapshot",
             p,
             value[AGC_W-1:0],
             entry.agc[p]
             ));
      end
    end
    cfg.rate = slow ? "2g5" : "5g";
    cfg.channel = MODEL_CHANNEL;
    cfg.slave = 0;
    for (int g = 0; g < NUM_GEARS; g++) env.read(REG_GEAR + 16'(4 * g), gears[g]);
    env.read(REG_AGC, agc_target);
    env.read(REG_LIMIT, limit);
    meta = {env.out_dir, "/link_meta.json"};
    abt_top_tests_pkg::write_meta(env, cfg, gears, agc_target[11:0], limit[23:16], dfe, entry,
                                  snr_lines);
    set_meta_parts(meta, echo_parts, ok);
    if (!ok) return;
    report = env.run_model({env.out_dir, "/link_dump.txt"}, meta);
    ok = abt_top_tests_pkg::read_model_columns(report, values, formats);
    if (!ok) return;
    foreach (model_snr[p]) model_snr[p] = values[p];
    foreach (formats_snr[p]) formats_snr[p] = formats[p];
  endtask

  function automatic void check_model(abt_env env, string where, real model_snr[NUM_PAIRS],
                                      real formats_snr[NUM_PAIRS]);
    real rtl;
    $display("  slicer SNR %s, checked on the %s column", where,
             abt_top_tests_pkg::checked_column(MODEL_CHANNEL));
    $display("    block / double-precision model / formats model / difference:");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      rtl = env.sink.snr_db(p);
      $display("    pair %0d  %6.2f / %6.2f / %6.2f / %5.2f dB", p, rtl, model_snr[p],
               formats_snr[p],
               rtl - abt_top_tests_pkg::checked_model(MODEL_CHANNEL, model_snr[p], formats_snr[p]));
      abt_top_tests_pkg::check_model_pair(MODEL_CHANNEL, {" ", where}, p, rtl, model_snr[p],
                                          formats_snr[p]);
    end
  endfunction

  // LINK, CAPTURE AND FAST RETRAIN WITH FEWER PARTITIONS
  task automatic parts_link(abt_env env);
    logic                            [31:0] saved          [int]       [ROW_WORDS];
    logic                            [31:0] value;
    int                                     dfe            [NUM_PAIRS] [ THP_TAPS];
    real                                    cancel_next    [NUM_PAIRS];
    real                                    cancel_data    [NUM_PAIRS];
    real                                    bound          [NUM_PAIRS];
    real                                    snr            [NUM_PAIRS];
    real                                    model_snr      [NUM_PAIRS];
    real                                    formats_snr    [NUM_PAIRS];
    fit_t                                   fit            [NUM_PAIRS];
    real                                    mse_before     [NUM_PAIRS];
    real                                    mse_after      [NUM_PAIRS];
    longint                                 errors_before  [NUM_PAIRS];
    longint                                 checked_before [NUM_PAIRS];
    longint                                 errors_early   [NUM_PAIRS];
    real                                    cancel_restored[NUM_PAIRS];
    real                                    cancel_later   [NUM_PAIRS];
    real                                    bound_later    [NUM_PAIRS];
    fit_t                                   fit_later      [NUM_PAIRS];
    abt_top_tests_pkg::model_state_t        entry;
    longint                                 snr_lines      [        2];
    longint                                 ended;
    longint                                 total;
    int                                     first_error;
    int                                     last_error;
    longint                                 data_symbols;
    longint                                 request;
    longint                                 latency;
    longint                                 valid_at;
    int unsigned                            restores;
    int unsigned                            datas;
    int                                     echo_parts;
    int                                     fd;
    bit                                     slow;
    bit                                     suits;
    bit                                     have_entry;
    bit                                     ok;
    watchdog_limit = longint'(arg_int("watchdog", 3_000_000));
    slow = arg_string("rate", "5g") != "5g";
    echo_parts = arg_int("parts", 7);
    data_symbols = longint'(arg_int("data_symbols", 12000));
    prepare(env, slow, echo_parts, ok);
    if (!ok) return;
    report_bounds(env, slow, echo_parts);

    // A count below what the cable needs cannot meet the cancellation target,
    // so such a run checks the measured figure against the truncation bound
    // only. The test list names such runs, and the plant must agree.
    suits = suits_cable(env, slow, echo_parts);
    check(suits == (arg_int("below_cable", 0) == 0), $sformatf(
          "ECHO_PARTS %0d %s the cable by the plant's responses, the test list says otherwise",
          echo_parts,
          suits ? "suits" : "does not suit"
          ));
    save_inactive(env, slow, echo_parts, saved);
    open_dump(env, fd);

    // TRAINING TO DATA
    train_to_data(env, slow, CMD_START, cancel_next, dfe, fd, ok);
    if (!ok) return;
    expect_link_status(env, slow, echo_parts, "STATUS in DATA");

    // the block's state for the model, from a capture as DATA is entered
    abt_top_tests_pkg::capture_state(env, entry, have_entry);
    if (have_entry) check_snapshot(env, slow, echo_parts, saved, ok);
    env.symbols(16 * BLOCK_LEN);
    check(env.line_vif.rx_valid === 1'b1, "pcs_rx_valid_o low 16 blocks into DATA");

    // DATA
    data_run(env, slow, echo_parts, data_symbols, cancel_data, snr, bound, fit, snr_lines);
    abt_top_tests_pkg::finish_dump(env, fd);
    check(env.line_vif.link_state == ST_DATA, $sformatf(
          "link left DATA during the data run, state %0d", env.line_vif.link_state));
    check_cancellation("in DATA", cancel_data, bound, suits);
    check_fit("in DATA", fit);
    check_symbols(env, "in DATA", NO_SYMBOLS, NO_SYMBOLS, data_symbols);
    foreach (errors_before[p]) begin
      errors_before[p]  = env.sink.errors[p];
      checked_before[p] = env.sink.checked[p];
    end
    foreach (model_snr[p]) model_snr[p] = -999.0;
    foreach (formats_snr[p]) formats_snr[p] = -999.0;
    if (have_entry)
      compare_model(env, slow, echo_parts, dfe, entry, snr_lines, model_snr, formats_snr, ok);

    // CAPTURE
    capture(env, ok);
    if (ok) check_snapshot(env, slow, echo_parts, saved, ok);
    if (!ok) begin
      print_link_results(env, slow, echo_parts, cancel_next, cancel_data, bound, snr, model_snr,
                         formats_snr, errors_before, checked_before);
      return;
    end

    // FAST RETRAIN
    env.symbols(8 * BLOCK_LEN);
    mean_mse(env, mse_before);
    env.write(REG_IRQ_STATUS, 32'h7FF);
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = env.cycles + 8 + longint'(rand_range(block_cycles - 1));
    request_retrain(env, request, restores, ok);
    if (ok) abt_top_corner_tests_pkg::wait_entry(env, ST_DATA, datas, 8 * RESTORE_LIMIT, ok);
    if (!ok) begin
      print_link_results(env, slow, echo_parts, cancel_next, cancel_data, bound, snr, model_snr,
                         formats_snr, errors_before, checked_before);
      return;
    end
    latency = env.state_since - request;
    if (!slow)
      check(latency <= RESTORE_LIMIT, $sformatf(
            "restore took %0d cycles from request to DATA, limit %0d", latency, RESTORE_LIMIT));
    else begin
      abt_top_corner_tests_pkg::wait_valid(env, 8 * block_cycles, valid_at);
      check(valid_at >= 0 && valid_at - request <= RESTORE_LIMIT_2G5, $sformatf(
            "restore took %0d cycles from request to pcs_rx_valid_o, limit %0d",
            valid_at - request, RESTORE_LIMIT_2G5));
    end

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
      abt_top_tests_pkg::measure_saved(env, "4,096 symbols after the restore", cancel_restored);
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

    // The restore loads zeros into the inactive lanes, and the link must be
    // back at its cancellation.
    forget_codes();
    symbols_copying(env, FIT_WINDOW + echo_span(slow) + 2 * BLOCK_LEN);
    measure_window(env, slow, echo_parts, "after the restore", cancel_later, bound_later,
                   fit_later);
    check_cancellation("after the restore", cancel_later, bound_later, suits);
    check_fit("after the restore", fit_later);

    // the post-restore check passes and the link keeps its count
    env.symbols(140 * BLOCK_LEN);
    env.read(REG_IRQ_STATUS, value);
    check(value[IRQ_RESTORE_DONE], $sformatf(
          "IRQ_STATUS 0x%03h, no RESTORE_DONE after the retrain", value[NUM_IRQ-1:0]));
    check(!value[IRQ_RESTORE_REFUSED] && !value[IRQ_FALLBACK] && !value[IRQ_MSE_CHECK_FAIL],
          $sformatf("IRQ_STATUS 0x%03h after the restore", value[NUM_IRQ-1:0]));
    expect_link_status(env, slow, echo_parts, "STATUS after the restore");
    check_symbols(env, "after the restore", checked_before, errors_before, 1);

    print_link_results(env, slow, echo_parts, cancel_next, cancel_data, bound, snr, model_snr,
                       formats_snr, errors_before, checked_before);
    $display("  request to DATA:                 %0d cycles", latency);
    if (slow) $display("  request to pcs_rx_valid_o:       %0d cycles, limit %0d", valid_at - request,
                       RESTORE_LIMIT_2G5);
    $display(
        "  symbol errors after the restore: %0d %0d %0d %0d, of them %0d %0d %0d %0d in the first 4,096 symbols",
        env.sink.errors[0] - errors_before[0], env.sink.errors[1] - errors_before[1],
        env.sink.errors[2] - errors_before[2], env.sink.errors[3] - errors_before[3],
        errors_early[0], errors_early[1], errors_early[2], errors_early[3]);
    $display("  symbols after DATA entry with errors: %0d to %0d", first_error, last_error);
    $display("  cancellation 4,096 symbols after the restore: %0.1f %0.1f %0.1f %0.1f dB",
             cancel_restored[0], cancel_restored[1], cancel_restored[2], cancel_restored[3]);
    $display("  cancellation after the restore:  %0.1f %0.1f %0.1f %0.1f dB", cancel_later[0],
             cancel_later[1], cancel_later[2], cancel_later[3]);
    $display(
        "  MSE before and 4,096 symbols after the restore: %0.1f/%0.1f %0.1f/%0.1f %0.1f/%0.1f %0.1f/%0.1f dB",
        db10(mse_before[0]), db10(mse_after[0]), db10(mse_before[1]), db10(mse_after[1]), db10(
        mse_before[2]), db10(mse_after[2]), db10(mse_before[3]), db10(mse_after[3]));
  endtask

  task automatic print_link_results(
      abt_env env, bit slow, int echo_parts, real cancel_next[NUM_PAIRS],
      real cancel_data[NUM_PAIRS], real bound[NUM_PAIRS], real snr[NUM_PAIRS],
      real model_snr[NUM_PAIRS], real formats_snr[NUM_PAIRS], longint errors[NUM_PAIRS],
      longint checked[NUM_PAIRS]);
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
    $display("  symbol errors in DATA:           %0d %0d %0d %0d of %0d", errors[0], errors[1],
             errors[2], errors[3], checked[0]);
    check_model(env, "in DATA", model_snr, formats_snr);
  endtask

  // PARTITION COUNT CHANGED BEFORE A FAST RETRAIN
  // With +after_capture the request follows the boundary of a running capture.
  task automatic parts_change(abt_env env);
    logic                            [31:0] saved         [int]       [ROW_WORDS];
    logic                            [31:0] value;
    int                                     dfe           [NUM_PAIRS] [ THP_TAPS];
    real                                    cancel        [NUM_PAIRS];
    real                                    snr           [NUM_PAIRS];
    real                                    bound         [NUM_PAIRS];
    real                                    model_snr     [NUM_PAIRS];
    real                                    formats_snr   [NUM_PAIRS];
    fit_t                                   fit           [NUM_PAIRS];
    longint                                 errors_before [NUM_PAIRS];
    longint                                 checked_before[NUM_PAIRS];
    abt_top_tests_pkg::model_state_t        entry;
    longint                                 snr_lines     [        2];
    longint                                 restore_entry;
    longint                                 request;
    int unsigned                            restores;
    int unsigned                            datas;
    int                                     old_parts;
    int                                     new_parts;
    int                                     fd;
    bit                                     slow;
    bit                                     suits_old;
    bit                                     suits_new;
    bit                                     have_entry;
    bit                                     after_capture;
    bit                                     busy;
    bit                                     ok;
    watchdog_limit = longint'(arg_int("watchdog", 3_000_000));
    slow = arg_string("rate", "5g") != "5g";
    after_capture = arg_int("after_capture", 0) != 0;
    old_parts = arg_int("parts", 7);
    new_parts = arg_int("new_parts", 5);
    prepare(env, slow, old_parts, ok);
    if (!ok) return;
    suits_old = suits_cable(env, slow, old_parts);
    suits_new = suits_cable(env, slow, new_parts);
    note($sformatf(
         "ECHO_PARTS %0d %s the cable, %0d %s it",
         old_parts,
         suits_old ? "suits" : "does not suit",
         new_parts,
         suits_new ? "suits" : "does not suit"
         ));
    save_inactive(env, slow, old_parts, saved);
    open_dump(env, fd);
    train_to_data(env, slow, CMD_START, cancel, dfe, fd, ok);
    if (!ok) return;
    env.symbols(16 * BLOCK_LEN);
    capture(env, ok);
    if (ok) check_snapshot(env, slow, old_parts, saved, ok);
    if (!ok) begin
      abt_top_tests_pkg::finish_dump(env, fd);
      return;
    end
    check_symbols(env, "in DATA in the old count", NO_SYMBOLS, NO_SYMBOLS, 0);

    // the records that the new count leaves out keep the first capture
    save_inactive(env, slow, new_parts, saved);

    // the write waits for the next request
    env.write(REG_MODE, (32'(new_parts) << 8) | 32'(slow));
    env.symbols(8 * BLOCK_LEN);
    expect_link_status(env, slow, old_parts, "STATUS after MODE.ECHO_PARTS was written in DATA");
    env.write(REG_IRQ_STATUS, 32'h7FF);

    // one block in RESTORE, refused, then full training in the new count
    restores = env.entries[ST_RESTORE];
    datas = env.entries[ST_DATA];
    request = env.cycles + 8 + longint'(rand_range(block_cycles - 1));
    if (after_capture) begin
      start_capture(env, ok);
      if (!ok) begin
        abt_top_tests_pkg::finish_dump(env, fd);
        return;
      end
      request = env.cycles + 8;
    end
    request_retrain(env, request, restores, ok);
    if (ok) begin
      restore_entry = env.state_since;
      abt_top_corner_tests_pkg::wait_fallback(env, 40 * block_cycles, ok);
    end
    if (!ok) begin
      abt_top_tests_pkg::finish_dump(env, fd);
      return;
    end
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

    // The capture is aborted and leaves no valid snapshot. Rows that it wrote
    // for the old count are its own, so the inactive rows are taken again.
    if (after_capture) begin
      check(!value[IRQ_CAPTURE_DONE], $sformatf(
            "IRQ_STATUS 0x%03h, no CAPTURE_DONE expected after the aborted capture",
            value[NUM_IRQ-1:0]
            ));
      abt_top_corner_tests_pkg::block_cycles = block_cycles;
      abt_top_corner_tests_pkg::wait_store_idle(env, 80, busy);
      env.read_expect(REG_STATUS, '0, 32'h1 << STATUS_SNAP_VALID,
                      "STATUS.SNAP_VALID after the aborted capture");
      save_inactive(env, slow, new_parts, saved);
    end

    // the relink, with the precode switch of its own exchange for the model
    abt_top_corner_tests_pkg::quiet_partner(env);
    env.sink.check_from = -1;
    env.write(REG_DESKEW, '0);
    env.symbols(8 * BLOCK_LEN);
    for (int p = 0; p < NUM_PAIRS; p++) env.frontend.precode_row[p] = -1;
    foreach (errors_before[p]) begin
      errors_before[p]  = env.sink.errors[p];
      checked_before[p] = env.sink.checked[p];
    end
    train_to_data(env, slow, CMD_PROCEED, cancel, dfe, fd, ok);
    if (!ok) return;
    expect_link_status(env, slow, new_parts, "STATUS in DATA after training in the new count");
    abt_top_tests_pkg::capture_state(env, entry, have_entry);
    env.symbols(16 * BLOCK_LEN);
    data_run(env, slow, new_parts, 8000, cancel, snr, bound, fit, snr_lines);
    abt_top_tests_pkg::finish_dump(env, fd);
    check_cancellation("in DATA after the change", cancel, bound, suits_new);
    check_fit("in DATA after the change", fit);
    check_symbols(env, "in the new count", checked_before, errors_before, 8000);
    foreach (model_snr[p]) model_snr[p] = -999.0;
    foreach (formats_snr[p]) formats_snr[p] = -999.0;
    if (have_entry)
      compare_model(env, slow, new_parts, dfe, entry, snr_lines, model_snr, formats_snr, ok);
    capture(env, ok);
    if (ok) check_snapshot(env, slow, new_parts, saved, ok);
    $display("RESULTS of parts_change, %s, ECHO_PARTS %0d to %0d", slow ? "2.5G" : "5G", old_parts,
             new_parts);
    $display("  cancellation in DATA in the new count: %0.1f %0.1f %0.1f %0.1f dB", cancel[0],
             cancel[1], cancel[2], cancel[3]);
    $display("  bound from the inactive echo:          %0.1f %0.1f %0.1f %0.1f dB", bound[0],
             bound[1], bound[2], bound[3]);
    $display("  symbol errors in the old count:        %0d %0d %0d %0d", errors_before[0],
             errors_before[1], errors_before[2], errors_before[3]);
    $display("  symbol errors in the new count:        %0d %0d %0d %0d",
             env.sink.errors[0] - errors_before[0], env.sink.errors[1] - errors_before[1],
             env.sink.errors[2] - errors_before[2], env.sink.errors[3] - errors_before[3]);
    check_model(env, "in DATA in the new count", model_snr, formats_snr);
  endtask

endpackage

// Canceller sum bench: pipeline restarts at every block phase, at both rates and across rate changes.
`timescale 1ns / 1ps

module tb_abt_ecsum_restart;
  import abt_pkg::*;

  // Figures of the unit note. The reading block of block n is n + 4 at 5G and n + 2 at 2.5G,
  // at the rate of the reading block.
  localparam int unsigned Lag = 20;  // SLICER_LAG of the unit note
  localparam int unsigned EstArrival5g = 247;  // first estimate point after its block starts
  localparam int unsigned EstArrival2g5 = 311;
  localparam int unsigned ReadBlocks5g = 4;
  localparam int unsigned ReadBlocks2g5 = 2;
  localparam int unsigned RCycle5g = 41;  // r of sample 0 in the reading block (297 - 4 * 64)
  localparam int unsigned RCycle2g5 = 100;  // 356 - 2 * 128
  localparam int unsigned ReplayLead = 4;  // replay start to the first r
  localparam int unsigned AlignBlocks = 5;

  localparam int unsigned MaxBlocks = 1200;
  localparam int unsigned MaxCycles = MaxBlocks * 2 * BLOCK_LEN;
  localparam int unsigned MaxRestarts = 160;
  localparam int unsigned WatchdogCycles = MaxCycles + 10_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // DUT
  timebase_t                               timebase;
  ctl_t                                    ctl;
  logic       [  NUM_PAIRS-1:0][ RX_W-1:0] rx;
  logic                                    rx_valid;
  xf_stream_t [  NUM_PAIRS-1:0]            echo_est;
  logic       [  NUM_PAIRS-1:0][  R_W-1:0] r;
  logic                                    r_valid;
  logic       [  NUM_PAIRS-1:0][ERR_W-1:0] slicer_err;
  logic                                    slicer_err_valid;
  logic       [  NUM_PAIRS-1:0][ERR_W-1:0] err;
  logic                                    err_valid;
  logic                                    err_first;
  logic       [TAG_EPOCH_W-1:0]            err_epoch;

  abt_ecsum dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .timebase_i        (timebase),
      .ctl_i             (ctl),
      .rx_i              (rx),
      .rx_valid_i        (rx_valid),
      .echo_est_i        (echo_est),
      .dc_fine_i         ('0),
      .r_o               (r),
      .r_valid_o         (r_valid),
      .slicer_err_i      (slicer_err),
      .slicer_err_valid_i(slicer_err_valid),
      .err_o             (err),
      .err_valid_o       (err_valid),
      .err_first_o       (err_first),
      .err_epoch_o       (err_epoch)
  );

  // SCHEDULE
  // Blocks follow each other without gaps. A restart lands at a block phase, and a rate change
  // only with a restart at phase 0.
  int blocks;
  int total_cycles;
  int epoch0;
  int est_shift;
  bit block_slow[MaxBlocks];  // 2.5G
  int block_start[MaxBlocks];
  int restarts;
  int restart_cycle[MaxRestarts];
  int fresh_block[MaxRestarts];  // first block that starts at or after the restart
  int restarts_upto[MaxCycles+1];  // restarts in cycles below the index

  function automatic int step_of(int n);
    return block_slow[n] ? 2 : 1;
  endfunction

  function automatic int length_of(int n);
    return step_of(n) * BLOCK_LEN;
  endfunction

  // Whether a restart falls in cycles first..last.
  function automatic bit restart_in(int first, int last);
    if (last < first) return 0;
    return restarts_upto[last+1] != restarts_upto[first];
  endfunction

  // STIMULUS
  abt_rand_pkg::abt_rand block_draws = new("blocks");  // inputs and estimates, drawn up front
  abt_rand_pkg::abt_rand error_draws = new("slicer_errors");  // driver, every cycle

  int rx_val[MaxBlocks][NUM_PAIRS][BLOCK_LEN];
  bit has_est[MaxBlocks];
  int est_exp[MaxBlocks][NUM_PAIRS];
  int est_re[MaxBlocks][NUM_PAIRS][BLOCK_LEN/2];
  int est_im[MaxBlocks][NUM_PAIRS][BLOCK_LEN/2];
  int est_block_at[MaxCycles];  // block whose estimate point is driven, or -1
  int est_pos_at[MaxCycles];  // position in the transform's order

  function automatic int bitrev6(int value);
    int out = 0;
    for (int b = 0; b < 6; b++) out = (out << 1) | ((value >> b) & 1);
    return out;
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int scale(int value, int exp);
    int shift = exp + 4;
    if (shift >= 0) return sat16(longint'(value) <<< shift);
    return int'((longint'(value) + (longint'(1) <<< (-shift - 1))) >>> (-shift));
  endfunction

  // MODEL
  // Every r that leaves, by the cycle it leaves in.
  int exp_block[MaxCycles];  // -1 for no r
  int last_leave[MaxBlocks];  // cycle of the last r of each block, or -1
  int exp_index[MaxCycles];
  bit exp_used[MaxCycles];  // the estimate is subtracted
  int schedule_errors;

  function automatic int expected_r(int n, int p, int i, bit used);
    int est = 0;
    if (used) begin
      est = (i % 2 == 0) ? est_re[n][p][i/2] : est_im[n][p][i/2];
      est = scale(est, est_exp[n][p]);
    end
    return sat16(longint'(16) * rx_val[n][p][i] - est);
  endfunction

  function automatic int write_cycle(int n, int i);
    return block_start[n] + step_of(n) * i;
  endfunction

  // A replay starts four cycles before its first r. A restart cancels a replay that starts in
  // its cycle and drops every r of a started replay that would leave after it. A block is read
  // back only if it was written since its slot was last reused, and its estimate is subtracted
  // only if no restart came after the block started and before its replay.
  function automatic void predict();
    int n;
    int first_r;
    int replay;
    int leave;
    int read;
    foreach (exp_block[t]) exp_block[t] = -1;
    foreach (last_leave[b]) last_leave[b] = -1;
    for (int m = 0; m < blocks; m++) begin
      n = m - (block_slow[m] ? ReadBlocks2g5 : ReadBlocks5g);
      if (n < 0) continue;
      first_r = block_start[m] + (block_slow[m] ? RCycle2g5 : RCycle5g);
      replay  = first_r - ReplayLead;
      if (block_start[n] >= replay) continue;
      if (n + AlignBlocks < blocks && block_start[n+AlignBlocks] <= replay) continue;
      for (int i = 0; i < BLOCK_LEN; i++) begin
        leave = first_r + step_of(m) * i;
        read  = leave - 3;
        if (leave >= total_cycles) continue;
        if (restart_in(replay, leave - 1)) continue;
        if (write_cycle(n, i) >= read) begin
          $error("schedule: sample %0d of block %0d is read before it is written", i, n);
          schedule_errors++;
        end
        if (n + AlignBlocks < blocks && write_cycle(n + AlignBlocks, i) == read) begin
          $error("schedule: sample %0d of block %0d is read in the cycle it is overwritten", i, n);
          schedule_errors++;
        end
        if (n + AlignBlocks < blocks && write_cycle(n + AlignBlocks, i) < read) continue;
        if (exp_block[leave] >= 0) begin
          $error("schedule: two r samples leave in cycle %0d", leave);
          schedule_errors++;
        end
        exp_block[leave] = n;
        exp_index[leave] = i;
        exp_used[leave]  = has_est[n] && !restart_in(block_start[n] + 1, replay - 1);
        last_leave[n]    = leave;
      end
    end
  endfunction

  // Estimates of every block, on the schedule of its own rate. An estimate leaving when a
  // restart comes stops after that cycle, as the transform unit's does, but one that starts
  // after the restart arrives whole, even for a block from before it.
  function automatic void place_estimates();
    int arrival;
    int t;
    foreach (est_block_at[c]) est_block_at[c] = -1;
    for (int n = 0; n < blocks; n++) begin
      if (!has_est[n]) continue;
      arrival = block_start[n] + est_shift + (block_slow[n] ? EstArrival2g5 : EstArrival5g);
      for (int q = 0; q < NUM_SLOTS; q += 2) begin
        t = arrival + q;
        if (t >= total_cycles) break;
        if (restart_in(arrival, t - 1)) break;
        if (est_block_at[t] >= 0) begin
          $error("schedule: estimates of blocks %0d and %0d meet in cycle %0d", est_block_at[t], n,
                 t);
          schedule_errors++;
        end
        est_block_at[t] = n;
        est_pos_at[t]   = q;
      end
    end
  endfunction

  // DRIVER
  int cycle;
  int drive_block;

  always @(posedge clk) begin
    int n;
    int c;
    int e;
    if (rst_n && cycle < total_cycles) begin
      if (drive_block + 1 < blocks && cycle >= block_start[drive_block+1]) drive_block++;
      n = drive_block;
      c = cycle - block_start[n];
      timebase.sym_en    <= (c % step_of(n) == 0);
      timebase.blk_start <= (c == 0);
      timebase.cycle     <= CYCLE_W'(c);
      timebase.epoch     <= EPOCH_W'(epoch0 + n);
      timebase.rate      <= block_slow[n] ? RATE_2G5 : RATE_5G;
      ctl.pipe_restart   <= restart_in(cycle, cycle);

      rx_valid           <= (c % step_of(n) == 0);
      for (int p = 0; p < NUM_PAIRS; p++) rx[p] <= RX_W'(rx_val[n][p][c/step_of(n)]);
      slicer_err_valid <= (c % step_of(n) == 0);
      for (int p = 0; p < NUM_PAIRS; p++) slicer_err[p] <= ERR_W'(error_draws.next32());

      echo_est <= '0;
      e = est_block_at[cycle];
      if (e >= 0) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          echo_est[p].valid     <= 1'b1;
          echo_est[p].first     <= (est_pos_at[cycle] == 0);
          echo_est[p].last      <= (bitrev6(est_pos_at[cycle]) == 31);
          echo_est[p].idx       <= SLOT_W'(bitrev6(est_pos_at[cycle]));
          echo_est[p].data.re   <= XF_W'(est_re[e][p][bitrev6(est_pos_at[cycle])]);
          echo_est[p].data.im   <= XF_W'(est_im[e][p][bitrev6(est_pos_at[cycle])]);
          echo_est[p].exp       <= XF_EXP_W'(est_exp[e][p]);
          echo_est[p].tag.kind  <= XF_OUT_IFFT;
          echo_est[p].tag.pair  <= PAIR_W'(p);
          echo_est[p].tag.epoch <= TAG_EPOCH_W'(epoch0 + e);
        end
      end
      cycle <= cycle + 1;
    end
  end

  // MONITOR
  // The error line holds the last Lag samples of r since the last restart. A restart empties
  // it after the cycle's own read.
  typedef struct {
    bit first;
    int epoch;
    int value[NUM_PAIRS];
  } line_word_t;

  line_word_t line         [          $];
  line_word_t due_error;
  bit         error_due;
  int         errors;
  int         r_checked;
  int         r_used;
  int         err_checked;
  int         fresh_checked[MaxRestarts];

  always @(posedge clk) begin
    int k;
    int n;
    int i;
    line_word_t word;
    k = cycle - 1;  // the cycle whose outputs are sampled here
    if (rst_n && k >= 0 && k < total_cycles) begin
      if ($isunknown({r_valid, r, err_valid, err, err_first, err_epoch})) begin
        $error("unknown output in cycle %0d", k);
        errors++;
      end

      // cancelled signal
      n = exp_block[k];
      if (r_valid !== (n >= 0)) begin
        $error("cycle %0d: r_valid %b, expected %b", k, r_valid, n >= 0);
        errors++;
      end
      if (n >= 0) begin
        i = exp_index[k];
        word.first = (i == 0);
        word.epoch = (epoch0 + n) % 16;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          word.value[p] = expected_r(n, p, i, exp_used[k]);
          if ($signed(r[p]) != word.value[p]) begin
            $error("r block %0d pair %0d sample %0d (cycle %0d): got %0d expected %0d", n, p, i, k,
                   $signed(r[p]), word.value[p]);
            errors++;
          end
        end
        r_checked++;
        if (exp_used[k]) r_used++;
        for (int j = 0; j < restarts; j++) begin
          if (fresh_block[j] == n && exp_used[k]) fresh_checked[j]++;
        end
      end

      // error samples
      if (err_valid !== error_due) begin
        $error("cycle %0d: err_valid %b, expected %b", k, err_valid, error_due);
        errors++;
      end else if (error_due) begin
        if (err_first !== due_error.first ||
            (due_error.first && err_epoch != TAG_EPOCH_W'(due_error.epoch))) begin
          $error("cycle %0d: err_first %b epoch %0d, expected %b epoch %0d", k, err_first,
                 err_epoch, due_error.first, due_error.epoch);
          errors++;
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if ($signed(err[p]) != due_error.value[p]) begin
            $error("cycle %0d: error sample of pair %0d got %0d expected %0d", k, p,
                   $signed(err[p]), due_error.value[p]);
            errors++;
          end
        end
        err_checked++;
      end
      error_due = (n >= 0) && (line.size() == Lag);
      if (error_due) due_error = line[0];
      if (restart_in(k, k)) begin
        line.delete();
      end else if (n >= 0) begin
        line.push_back(word);
        if (line.size() > Lag) void'(line.pop_front());
      end
    end
  end

  // WATCHDOG
  int cycles_run;
  always @(posedge clk) begin
    cycles_run++;
    if (cycles_run > WatchdogCycles) begin
      $error("watchdog");
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // SEQUENCE
  function automatic void add_restart(int block, int phase);
    restart_cycle[restarts] = block_start[block] + phase;
    fresh_block[restarts]   = (phase == 0) ? block : block + 1;
    restarts++;
  endfunction

  initial begin
    int seed;
    bit slow;
    bit sweep;
    int flips;
    int next_restart;
    int gap;
    int phase;
    int done_at;
    int eligible;
    int fresh_ok;

    rst_n <= 1'b0;  // an edge at time zero, so every asynchronous reset sees it
    schedule_errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    slow  = $test$plusargs("RATE_2G5");
    sweep = $test$plusargs("PHASES");
    if (!$value$plusargs("RATE_FLIPS=%d", flips)) flips = 0;
    if (!$value$plusargs("EST_SHIFT=%d", est_shift)) est_shift = 0;
    epoch0 = 16'hFFF0 + seed;  // the time base epoch wraps early in the run

    // Blocks and restarts. In the phase sweep every phase of the block gets a restart, every
    // fourth one in the block after the previous restart. With rate flips each restart is at
    // phase 0 and changes the rate, every fourth one 1 to 3 blocks after the previous one and
    // the others 6 to 9 blocks after it.
    blocks = 0;
    restarts = 0;
    next_restart = 8;
    phase = 0;
    done_at = -1;
    while (blocks < MaxBlocks) begin
      block_slow[blocks]  = slow;
      block_start[blocks] = (blocks == 0) ? 0 : block_start[blocks-1] + length_of(blocks - 1);
      if (blocks == next_restart) begin
        if (sweep && phase < length_of(blocks) && restarts < MaxRestarts) begin
          add_restart(blocks, phase);
          phase++;
          next_restart = blocks + ((restarts % 4 == 3) ? 1 : 7);
        end else if (!sweep && restarts < flips && restarts < MaxRestarts) begin
          slow = !slow;
          block_slow[blocks] = slow;
          add_restart(blocks, 0);
          next_restart = blocks + ((restarts % 4 == 3) ? 1 + (restarts / 4) % 3 : 6 + (restarts * 3) % 4);
        end else begin
          done_at = blocks;
        end
      end
      blocks++;
      if (done_at >= 0 && blocks >= done_at + 10) break;
    end
    total_cycles = block_start[blocks-1] + length_of(blocks - 1);
    if (done_at < 0 || restarts == 0 || (sweep && phase < step_of(0) * BLOCK_LEN)) begin
      $error("schedule holds %0d restarts, phases up to %0d", restarts, phase);
      schedule_errors++;
    end

    foreach (restarts_upto[t]) restarts_upto[t] = 0;
    for (int j = 0; j < restarts; j++) restarts_upto[restart_cycle[j]+1]++;
    for (int t = 1; t <= MaxCycles; t++) restarts_upto[t] += restarts_upto[t-1];

    for (int n = 0; n < blocks; n++) begin
      has_est[n] = (n % 5 != 3);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        est_exp[n][p] = block_draws.range(18) - 12;
        for (int i = 0; i < BLOCK_LEN; i++) begin
          rx_val[n][p][i] = (n == 2) ? ((i % 2 == 0) ? 2047 : -2048) : block_draws.range(4095) - 2048;
        end
        for (int m = 0; m < BLOCK_LEN / 2; m++) begin
          est_re[n][p][m] = block_draws.range(65535) - 32768;
          est_im[n][p][m] = block_draws.range(65535) - 32768;
        end
      end
    end
    for (int j = 0; j < restarts; j++) has_est[fresh_block[j]] = 1'b1;

    place_estimates();
    predict();

    // A restart is checked for its first estimate when the replay of its first fresh block
    // ends before the next restart.
    eligible = 0;
    for (int j = 0; j < restarts; j++) begin
      int last;
      last = last_leave[fresh_block[j]];
      if (last >= 0 && (j + 1 == restarts || restart_cycle[j+1] > last)) begin
        eligible++;
      end else begin
        fresh_block[j] = -1;
      end
    end

    errors = 0;
    cycle = 0;
    drive_block = 0;
    timebase = '0;
    ctl = '0;
    ctl.err_src = ERR_CANCELLED;
    rx = '0;
    rx_valid = 1'b0;
    echo_est = '0;
    slicer_err = '0;
    slicer_err_valid = 1'b0;
    repeat (3 + seed % 4) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= total_cycles);
    @(posedge clk);

    fresh_ok = 0;
    for (int j = 0; j < restarts; j++) begin
      if (fresh_block[j] < 0) continue;
      if (fresh_checked[j] == BLOCK_LEN) fresh_ok++;
      else begin
        $error("restart %0d in cycle %0d: %0d samples of block %0d had their estimate", j,
               restart_cycle[j], fresh_checked[j], fresh_block[j]);
        errors++;
      end
    end
    if (eligible < restarts / 2) begin
      $error("only %0d of %0d restarts could be checked for their first estimate", eligible,
             restarts);
      errors++;
    end
    $display("%0d blocks, %0d restarts, %0d first estimates after a restart on time", blocks,
             restarts, fresh_ok);
    $display("checked %0d r samples (%0d with an estimate) and %0d error samples", r_checked,
             r_used, err_checked);
    errors += schedule_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule

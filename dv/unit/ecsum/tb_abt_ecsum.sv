// Canceller sum bench: alignment, estimate scaling, subtraction and error framing.
`timescale 1ns / 1ps

module tb_abt_ecsum;
  import abt_pkg::*;

  localparam int unsigned Blocks = 16;
  localparam int unsigned Lag = 20;  // SLICER_LAG of the unit note
  localparam int unsigned EstArrival5g = 247;  // first estimate point, from the transform note
  localparam int unsigned EstArrival2g5 = 311;
  localparam int unsigned RDue5g = 297;  // r of sample 0, from the unit note
  localparam int unsigned RDue2g5 = 356;
  localparam int unsigned WatchdogCycles = 50_000;
  localparam int unsigned FineSpan = 16;  // cycles that each DC fine offset is held
  localparam int unsigned FineSpans = 512;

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
  logic       [  NUM_PAIRS-1:0][  R_W-1:0] dc_fine;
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
      .dc_fine_i         (dc_fine),
      .r_o               (r),
      .r_valid_o         (r_valid),
      .slicer_err_i      (slicer_err),
      .slicer_err_valid_i(slicer_err_valid),
      .err_o             (err),
      .err_valid_o       (err_valid),
      .err_first_o       (err_first),
      .err_epoch_o       (err_epoch)
  );

  // STIMULUS
  abt_rand_pkg::abt_rand block_draws = new("blocks");  // inputs and estimates, drawn up front
  abt_rand_pkg::abt_rand error_draws = new("slicer_errors");  // driver, every cycle

  bit rate_2g5;
  int est_shift;  // estimate arrival against the nominal time, in cycles
  int block_cycles;
  int step;
  int epoch0;
  int rx_val[Blocks][NUM_PAIRS][BLOCK_LEN];
  bit has_est[Blocks];
  int est_exp[Blocks][NUM_PAIRS];
  int est_re[Blocks][NUM_PAIRS][BLOCK_LEN/2];
  int est_im[Blocks][NUM_PAIRS][BLOCK_LEN/2];
  int fine_val[FineSpans][NUM_PAIRS];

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

  // The estimate is data * 2^exp ADC LSB, taken to s11.4.
  function automatic int scale(int value, int exp);
    int shift = exp + 4;
    if (shift >= 0) return sat16(longint'(value) <<< shift);
    return int'((longint'(value) + (longint'(1) <<< (-shift - 1))) >>> (-shift));
  endfunction

  // The fine offset is taken in the cycle that forms r, the one before r leaves.
  function automatic int expected_r(int n, int p, int i);
    int est = 0;
    int formed;
    if (has_est[n]) begin
      est = (i % 2 == 0) ? est_re[n][p][i/2] : est_im[n][p][i/2];
      est = scale(est, est_exp[n][p]);
    end
    formed = n * block_cycles + (rate_2g5 ? RDue2g5 + 2 * i : RDue5g + i) - 1;
    return sat16(longint'(16) * rx_val[n][p][i] - est - fine_val[formed/FineSpan][p]);
  endfunction

  // DRIVER
  int cycle;
  int switch_cycle;  // error source changes to the slicer here

  always @(posedge clk) begin
    int b;
    int c;
    int q;
    int n;
    if (rst_n) begin
      b = cycle / block_cycles;
      c = cycle % block_cycles;
      timebase.sym_en    <= (c % step == 0);
      timebase.blk_start <= (c == 0);
      timebase.cycle     <= CYCLE_W'(c);
      timebase.epoch     <= EPOCH_W'(epoch0 + b);
      timebase.rate      <= rate_2g5 ? RATE_2G5 : RATE_5G;
      ctl.err_src        <= (cycle >= switch_cycle) ? ERR_SLICER : ERR_CANCELLED;

      rx_valid           <= (b < Blocks) && (c % step == 0);
      for (int p = 0; p < NUM_PAIRS; p++) rx[p] <= RX_W'((b < Blocks) ? rx_val[b][p][c/step] : 0);

      for (int p = 0; p < NUM_PAIRS; p++) begin
        dc_fine[p] <= R_W'(fine_val[(cycle/FineSpan)%FineSpans][p]);
      end

      slicer_err_valid <= (c % step == 0);
      for (int p = 0; p < NUM_PAIRS; p++) slicer_err[p] <= ERR_W'(error_draws.next32());

      // Estimate of block n, in the transform unit's order: point bitrev6(q) at even q.
      echo_est <= '0;
      for (n = 0; n < Blocks; n++) begin
        q = cycle - n * block_cycles - est_shift - (rate_2g5 ? EstArrival2g5 : EstArrival5g);
        if (has_est[n] && q >= 0 && q < NUM_SLOTS && q % 2 == 0) begin
          for (int p = 0; p < NUM_PAIRS; p++) begin
            echo_est[p].valid     <= 1'b1;
            echo_est[p].first     <= (q == 0);
            echo_est[p].last      <= (bitrev6(q) == 31);
            echo_est[p].idx       <= SLOT_W'(bitrev6(q));
            echo_est[p].data.re   <= XF_W'(est_re[n][p][bitrev6(q)]);
            echo_est[p].data.im   <= XF_W'(est_im[n][p][bitrev6(q)]);
            echo_est[p].exp       <= XF_EXP_W'(est_exp[n][p]);
            echo_est[p].tag.kind  <= XF_OUT_IFFT;
            echo_est[p].tag.pair  <= PAIR_W'(p);
            echo_est[p].tag.epoch <= TAG_EPOCH_W'(epoch0 + n);
          end
        end
      end
      cycle <= cycle + 1;
    end
  end

  // MONITOR
  int errors;
  int r_checked;
  int err_checked;
  int r_block;
  int r_index;
  int e_block;
  int e_index;
  int last_slicer [NUM_PAIRS];
  bit slicer_seen;

  always @(posedge clk) begin
    int due;
    if (rst_n && r_valid) begin
      due = r_block * block_cycles + (rate_2g5 ? RDue2g5 + 2 * r_index : RDue5g + r_index);
      if (r_block >= Blocks) begin
        $error("r beyond the stimulus");
        errors++;
      end else begin
        if (cycle != due + 1) begin
          $error("r of block %0d sample %0d at cycle %0d, due %0d", r_block, r_index, cycle - 1,
                 due);
          errors++;
        end
        // the converter interface takes r only in symbol cycles
        if (rate_2g5 && ((cycle - 1) % 2 != 0)) begin
          $error("r of block %0d sample %0d outside a symbol cycle", r_block, r_index);
          errors++;
        end
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if ($signed(r[p]) != expected_r(r_block, p, r_index)) begin
            $error("r block %0d pair %0d sample %0d: got %0d expected %0d", r_block, p, r_index,
                   $signed(r[p]), expected_r(r_block, p, r_index));
            errors++;
          end
        end
      end
      r_checked++;
      r_index++;
      if (r_index == BLOCK_LEN) begin
        r_index = 0;
        r_block++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (err_first != (e_index == 0)) begin
        $error("err_first wrong at block %0d sample %0d", e_block, e_index);
        errors++;
      end
      if (err_first && err_epoch != TAG_EPOCH_W'(epoch0 + e_block)) begin
        $error("error block %0d: epoch %0d", e_block, err_epoch);
        errors++;
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        int want;
        want = (ctl.err_src == ERR_SLICER) ? last_slicer[p] : expected_r(e_block, p, e_index);
        if (ctl.err_src == ERR_SLICER && !slicer_seen) continue;
        if ($signed(err[p]) != want) begin
          $error("error block %0d pair %0d sample %0d: got %0d expected %0d", e_block, p, e_index,
                 $signed(err[p]), want);
          errors++;
        end
      end
      err_checked++;
      e_index++;
      if (e_index == BLOCK_LEN) begin
        e_index = 0;
        e_block++;
      end
    end
    if (rst_n && slicer_err_valid) begin
      for (int p = 0; p < NUM_PAIRS; p++) last_slicer[p] = $signed(slicer_err[p]);
      slicer_seen = 1'b1;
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
  initial begin
    int seed;
    rst_n <= 1'b0;  // an edge at time zero, so every asynchronous reset sees it
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rate_2g5 = $test$plusargs("RATE_2G5");
    if (!$value$plusargs("EST_SHIFT=%d", est_shift)) est_shift = 0;
    step = rate_2g5 ? 2 : 1;
    block_cycles = step * BLOCK_LEN;
    epoch0 = 9;
    for (int n = 0; n < Blocks; n++) begin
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

    // DC fine offsets, mostly small and sometimes at the extremes
    for (int k = 0; k < FineSpans; k++) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        fine_val[k][p] = (k % 7 == 5) ? int'(block_draws.range(65535)) - 32768 :
            int'(block_draws.range(64)) - 32;
      end
    end

    errors = 0;
    cycle = 0;
    switch_cycle = (Blocks / 2) * block_cycles + (rate_2g5 ? RDue2g5 : RDue5g);
    timebase = '0;
    ctl = '0;
    rx = '0;
    dc_fine = '0;
    rx_valid = 1'b0;
    echo_est = '0;
    slicer_err = '0;
    slicer_err_valid = 1'b0;
    repeat (3 + seed % 4) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= (Blocks + 6) * block_cycles);
    if (r_checked != Blocks * BLOCK_LEN) begin
      $error("%0d r samples, expected %0d", r_checked, Blocks * BLOCK_LEN);
      errors++;
    end
    if (err_checked != Blocks * BLOCK_LEN - Lag) begin
      $error("%0d error samples, expected %0d", err_checked, Blocks * BLOCK_LEN - Lag);
      errors++;
    end
    $display("checked %0d r samples and %0d error samples", r_checked, err_checked);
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

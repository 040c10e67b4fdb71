// Transform unit, filter bank, update, canceller sum and snapshot store against NumPy vectors.
`include "abt_assert.svh"

module tb_canc_chain;
  import abt_pkg::*;
  import abt_xform_pkg::SLICER_LAG;
  import abt_xform_pkg::out_stream_t;
  import abt_rxeq_pkg::FFE_MAIN;

  // LIMITS
  localparam int unsigned MaxBlocks = 1280;
  localparam int unsigned MaxGears = 4;
  localparam int unsigned MaxSymbols = MaxBlocks * BLOCK_LEN;
  localparam int unsigned Tolerance = 32;  // 2 ADC LSB in r units (s11.4)
  localparam real DbMargin = 3.0;  // allowed shortfall against the model
  localparam int unsigned DrainCycles = 800;
  localparam int unsigned MaxReport = 20;
  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned SnapTaps = 64;
  localparam int unsigned CaptureAfter = 10;  // blocks from the load sweep to the capture
  localparam int R6Tolerance = 1 << 12;  // coefficient LSB, constraint turnaround residue

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #1.25 clk = ~clk;

  // Block 0 starts in the first cycle after reset.
  always_ff @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // PARAMETERS AND VECTORS
  int errors = 0;
  string scenario;
  string dir;
  int blocks;
  int rate_2g5;
  int load_sweep;
  int check_from;
  int model_db_x100;
  int model_echo_db_x100;
  int target_db_x100;
  int gears;
  int gear_block[MaxGears];
  int gear_shift[MaxGears];
  string channel;
  string gear_text;
  int step_shift;
  int settle_db;
  int period;
  int seed;
  logic [39:0] tx_mem[MaxSymbols];
  logic [47:0] rx_mem[MaxSymbols];
  logic [63:0] expect_mem[MaxSymbols];
  coef_word_t coef_mem[NUM_SLOTS];
  // a record line: exponent byte, row shifts two bits each with row 3 highest, taps
  logic [SnapTaps*SNAP_TAP_W+15:0] cap_expect_mem[Lanes];
  coef_word_t restore_expect_mem[NUM_SLOTS];
  logic [FFE_TAPS*FFE_COEF_W-1:0] ffe_mem[NUM_PAIRS];
  logic [3:0] quad_expect_mem[NUM_PAIRS*(NUM_SLOTS+1)];
  string ffe_shape;
  int snap_parts;
  int capture_lead;  // blocks of held constraint launches before the capture, 0 for none
  int abort_at;  // cycles from a restore request to its stop, 0 for no aborted restore
  string abort_phase;  // store phase that the stop must meet, load, verify or pass
  string abort_meets;  // first point that enters the paths with the abort, out or err
  int band_lo;
  int band_hi;
  int model_band_db_x100;
  int rise_db_x100;

  function automatic int read_param(string path, string name, int fallback);
    int fd;
    int value;
    string key;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      if (key == name) begin
        $fclose(fd);
        return value;
      end
    end
    $fclose(fd);
    return fallback;
  endfunction

  // DUT
  timebase_t timebase;
  ctl_t ctl;
  logic [NUM_PAIRS-1:0][DAC_W-1:0] tx;
  logic tx_valid;
  logic [NUM_PAIRS-1:0][RX_W-1:0] rx;
  logic rx_valid;

  xf_stream_t [NUM_PAIRS-1:0] tx_spec;
  xf_stream_t [NUM_PAIRS-1:0] echo_est;
  xf_stream_t [NUM_PAIRS-1:0] err_spec;
  out_stream_t [NUM_PAIRS-1:0] out_spec;
  xf_stream_t con_to_xf;
  xf_stream_t con_from_xf;
  xf_stream_t cap_to_xf;
  xf_stream_t cap_fft_to_xf;
  xf_stream_t cap_from_xf;
  xf_stream_t ffe_to_xf;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps;
  xf_stream_t [NUM_RES_STREAMS-1:0] res_from_xf;
  xf_stream_t [NUM_RES_STREAMS-1:0] res_to_xf;
  snap_job_t snap_job;
  abt_canc_pkg::sweep_t sweep;
  coef_word_t coef_rd;
  fdl_word_t fdl_rd;
  fdl_exp_t fdl_exp;
  logic update_wr_valid;
  logic [SLOT_W-1:0] update_wr_slot;
  coef_word_t update_wr;
  coef_word_t coef_wr;
  logic [NUM_PAIRS-1:0][R_W-1:0] r;
  logic r_valid;
  logic [NUM_PAIRS-1:0][ERR_W-1:0] err;
  logic [NUM_PAIRS-1:0][ERR_W-1:0] slicer_err = '0;
  logic err_valid;
  logic err_first;
  logic [TAG_EPOCH_W-1:0] err_epoch;

  abt_xform u_xform (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .timebase_i (timebase),
      .ctl_i      (ctl),
      .snap_job_i (snap_job),
      .tx_i       (tx),
      .tx_valid_i (tx_valid),
      .err_i      (err),
      .err_valid_i(err_valid),
      .err_first_i(err_first),
      .err_epoch_i(err_epoch),
      .out_spec_i (out_spec),
      .con_i      (con_to_xf),
      .cap_i      (cap_to_xf),
      .cap_fft_i  (cap_fft_to_xf),
      .ffe_i      (ffe_to_xf),
      .res_i      (res_to_xf),
      .tx_spec_o  (tx_spec),
      .echo_est_o (echo_est),
      .err_spec_o (err_spec),
      .con_o      (con_from_xf),
      .cap_o      (cap_from_xf),
      .res_o      (res_from_xf)
  );

  abt_fbank u_fbank (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timebase_i     (timebase),
      .ctl_i          (ctl),
      .tx_spec_i      (tx_spec),
      .out_spec_o     (out_spec),
      .sweep_o        (sweep),
      .coef_rd_o      (coef_rd),
      .fdl_rd_o       (fdl_rd),
      .fdl_exp_o      (fdl_exp),
      .coef_wr_valid_i(update_wr_valid),
      .coef_wr_slot_i (update_wr_slot),
      .coef_wr_i      (coef_wr)
  );

  abt_update u_update (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timebase_i     (timebase),
      .ctl_i          (ctl),
      .snap_job_i     (snap_job),
      .tx_spec_i      (tx_spec),
      .err_spec_i     (err_spec),
      .sweep_i        (sweep),
      .coef_rd_i      (coef_rd),
      .fdl_rd_i       (fdl_rd),
      .fdl_exp_i      (fdl_exp),
      .coef_wr_valid_o(update_wr_valid),
      .coef_wr_slot_o (update_wr_slot),
      .coef_wr_o      (update_wr),
      .con_o          (con_to_xf),
      .con_i          (con_from_xf),
      .cap_o          (cap_to_xf),
      .cap_fft_o      (cap_fft_to_xf),
      .res_i          (res_from_xf),
      .ffe_taps_i     (ffe_taps),
      .ffe_o          (ffe_to_xf)
  );

  abt_ecsum u_ecsum (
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
      .slicer_err_valid_i(1'b1),
      .err_o             (err),
      .err_valid_o       (err_valid),
      .err_first_o       (err_first),
      .err_epoch_o       (err_epoch)
  );

  // SNAPSHOT STORE
  logic snap_capture = 1'b0;
  logic snap_restore = 1'b0;
  logic snap_abort = 1'b0;
  logic snap_busy;
  logic snap_valid;
  logic snap_done;
  logic snap_pass;
  logic snap_refuse;
  logic win_req = 1'b0;
  logic [SNAP_ADDR_W-1:0] win_addr = '0;
  logic win_ack;
  logic [APB_DATA_W-1:0] win_rdata;
  logic win_err;

  abt_snap u_snap (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timebase_i       (timebase),
      .ctl_i            (ctl),
      .cfg_i            ('0),
      .capture_i        (snap_capture),
      .restore_i        (snap_restore),
      .abort_i          (snap_abort),
      .busy_o           (snap_busy),
      .valid_o          (snap_valid),
      .done_o           (snap_done),
      .pass_o           (snap_pass),
      .refuse_o         (snap_refuse),
      .mse_ref_o        (),
      .win_req_i        (win_req),
      .win_we_i         (1'b0),
      .win_addr_i       (win_addr),
      .win_wdata_i      ('0),
      .win_ack_o        (win_ack),
      .win_rdata_o      (win_rdata),
      .win_err_o        (win_err),
      .job_o            (snap_job),
      .cap_i            (cap_from_xf),
      .res_o            (res_to_xf),
      .ffe_taps_i       ('0),
      .freq_i           ('0),
      .agc_gain_i       ('0),
      .dc_offset_i      ('0),
      .mse_lt_i         ('0),
      .ffe_load_o       (),
      .ffe_load_taps_o  (),
      .freq_load_o      (),
      .freq_load_value_o(),
      .conv_load_o      (),
      .agc_load_gain_o  (),
      .dc_load_o        ()
  );

  // COEFFICIENT LOAD
  // In the load sweep the bench's word replaces the update's, at the update's own timing.
  // With adaptation off the update then writes back every word as it was read.
  int unsigned coef_writes = 0;
  logic loading;

  assign loading = (scenario == "conv" || scenario == "snap" || scenario == "data") &&
      (int'(coef_writes / NUM_SLOTS) == load_sweep);
  assign coef_wr = loading ? coef_mem[update_wr_slot] : update_wr;

  always_ff @(posedge clk) begin
    if (update_wr_valid) begin
      coef_writes <= coef_writes + 1;
    end
  end

  // SWEEP GRAB
  // Keeps every word that the update writes in the next whole sweep after grab_arm is set.
  logic grab_arm = 1'b0;
  logic grabbing = 1'b0;
  logic grab_done = 1'b0;
  coef_word_t grab_mem[NUM_SLOTS];
  coef_word_t held_mem[NUM_SLOTS];  // coefficients held through the capture

  always @(posedge clk) begin
    if (update_wr_valid) begin
      if (update_wr_slot == '0) begin
        grabbing <= grab_arm;
        if (grab_arm) begin
          grab_arm <= 1'b0;
          grab_mem[0] <= update_wr;
        end
      end else if (grabbing) begin
        grab_mem[update_wr_slot] <= update_wr;
        if (update_wr_slot == SLOT_W'(NUM_SLOTS - 1)) begin
          grabbing  <= 1'b0;
          grab_done <= 1'b1;
        end
      end
    end
  end

  task automatic grab_sweep(string what);
    int waited;
    @(negedge clk);
    grab_done = 1'b0;
    grab_arm  = 1'b1;
    waited    = 0;
    @(negedge clk);
    while (!(grab_done && !grab_arm && !grabbing) && waited < 4 * period) begin
      @(negedge clk);
      waited++;
    end
    if (!grab_done) begin
      $display("[%0d] %s: no whole sweep to grab", cycle, what);
      errors++;
    end
  endtask

  // STIMULUS
  always @(posedge clk) begin
    int b;
    int c;
    int k;
    if (rst_n) begin
      b = cycle / period;
      c = cycle % period;
      k = b * BLOCK_LEN + (rate_2g5 ? c / 2 : c);
      timebase.sym_en    <= !rate_2g5 || (c % 2 == 0);
      timebase.blk_start <= (c == 0);
      timebase.cycle     <= CYCLE_W'(c);
      timebase.epoch     <= EPOCH_W'(b);
      timebase.rate      <= rate_2g5 ? RATE_2G5 : RATE_5G;
      tx_valid           <= (b < blocks) && (!rate_2g5 || (c % 2 == 0));
      rx_valid           <= (b < blocks) && (!rate_2g5 || (c % 2 == 0));
      for (int p = 0; p < NUM_PAIRS; p++) begin
        tx[p] <= (b < blocks) ? tx_mem[k][DAC_W*p+:DAC_W] : '0;
        rx[p] <= (b < blocks) ? rx_mem[k][RX_W*p+:RX_W] : '0;
      end
    end
  end

  // CANCELLED OUTPUT
  // r leaves in sample order, one per symbol, from sample 0 of block 0.
  int unsigned r_count = 0;
  int checks = 0;
  real worst = 0.0;
  real sum_sq = 0.0;
  real block_rx = 0.0;
  real block_left = 0.0;
  real block_db[MaxBlocks];
  real block_xt = 0.0;
  real block_left_xt = 0.0;
  real block_echo_db[MaxBlocks];
  real block_left_wave[NUM_PAIRS][BLOCK_LEN];
  real block_xt_wave[NUM_PAIRS][BLOCK_LEN];
  real band_left[MaxBlocks];
  real band_xt[MaxBlocks];

  // Energy of bins band_lo..band_hi of the 64-point DFT of one block of every pair
  function automatic real band_energy(ref real wave[NUM_PAIRS][BLOCK_LEN]);
    real energy;
    energy = 0.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = band_lo; k <= band_hi; k++) begin
        real re;
        real im;
        re = 0.0;
        im = 0.0;
        for (int n = 0; n < BLOCK_LEN; n++) begin
          re += wave[p][n] * $cos(2.0 * 3.14159265358979 * k * n / BLOCK_LEN);
          im -= wave[p][n] * $sin(2.0 * 3.14159265358979 * k * n / BLOCK_LEN);
        end
        energy += re * re + im * im;
      end
    end
    return energy;
  endfunction

  always @(posedge clk) begin
    if (rst_n && r_valid) begin
      int b;
      b = r_count / BLOCK_LEN;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        real got;
        real rx_value;
        got = real'($signed(r[p]));
        rx_value = real'($signed(rx_mem[r_count][RX_W*p+:RX_W]));
        block_rx += rx_value * rx_value;
        block_left += (got / 16.0) * (got / 16.0);
        // expect.hex holds the noiseless crosstalk in training, and 16 rx - r is the estimate.
        if (scenario == "train" || scenario == "data") begin
          real clean;
          real left;
          clean = real'($signed(expect_mem[r_count][16*p+:16]));
          left  = clean - 16.0 * rx_value + got;
          block_xt += (clean / 16.0) * (clean / 16.0);
          block_left_xt += (left / 16.0) * (left / 16.0);
          block_left_wave[p][r_count%BLOCK_LEN] = left / 16.0;
          block_xt_wave[p][r_count%BLOCK_LEN]   = clean / 16.0;
        end
        if (scenario == "conv" && b >= check_from && b < blocks) begin
          real wanted;
          real diff;
          wanted = real'($signed(expect_mem[r_count][16*p+:16]));
          diff   = (got > wanted) ? got - wanted : wanted - got;
          checks++;
          sum_sq += diff * diff;
          if (diff > worst) worst = diff;
          if (diff > Tolerance) begin
            if (errors < MaxReport) begin
              $display("[%0d] MISMATCH block %0d sample %0d pair %0d: r %0d, expected %0d", cycle,
                       b, r_count % BLOCK_LEN, p, $signed(r[p]), $rtoi(wanted));
            end
            errors++;
          end
        end
      end
      if (r_count % BLOCK_LEN == BLOCK_LEN - 1) begin
        block_db[b] = 10.0 * $log10(block_rx / ((block_left > 0.0) ? block_left : 1.0e-30));
        block_echo_db[b] = 10.0 * $log10(((block_xt > 0.0) ? block_xt : 1.0e-30) /
                                         ((block_left_xt > 0.0) ? block_left_xt : 1.0e-30));
        if (scenario == "data") begin
          band_left[b] = band_energy(block_left_wave);
          band_xt[b]   = band_energy(block_xt_wave);
        end
        block_rx = 0.0;
        block_left = 0.0;
        block_xt = 0.0;
        block_left_xt = 0.0;
      end
      r_count <= r_count + 1;
    end
  end

  // SLICER ERROR
  // With the partner silent the slicer error is the FFE output of r about the main tap. The
  // canceller sum pairs the error of sample n with r(n + SLICER_LAG), so each error is formed
  // from the samples seen so far and held until the next sample.
  int r_seen[NUM_PAIRS][MaxSymbols];

  always @(posedge clk) begin
    if (rst_n && r_valid) begin
      int n;
      n = int'(r_count) + 1 - int'(SLICER_LAG);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        longint sum;
        r_seen[p][r_count] = int'($signed(r[p]));
        sum = 0;
        for (int k = 0; k < FFE_TAPS; k++) begin
          int index;
          index = n + int'(FFE_MAIN) - k;
          if (index >= 0 && index <= int'(r_count)) begin
            sum += longint'($signed(ffe_taps[p][k])) * longint'(r_seen[p][index]);
          end
        end
        sum = (sum + (longint'(1) <<< (FFE_COEF_FRAC - 1))) >>> FFE_COEF_FRAC;
        if (sum > 32767) sum = 32767;
        if (sum < -32768) sum = -32768;
        slicer_err[p] <= ERR_W'(sum);
      end
    end
  end

  // ERROR BLOCK PER SWEEP
  // Every sweep from the update delay on must find the error block of its own block minus
  // the delay, at either rate.
  int unsigned sweeps = 0;
  int sweeps_matched = 0;
  int sweeps_missed = 0;
  int delay;

  always @(posedge clk) begin
    if (rst_n && u_update.slot_in.first) begin
      if (sweeps > delay && sweeps < blocks) begin
        if (u_update.err_matches) begin
          sweeps_matched++;
        end else begin
          sweeps_missed++;
          if (sweeps_missed <= MaxReport && scenario != "snap") begin
            $display("[%0d] sweep %0d found no error block of block %0d", cycle, sweeps,
                     sweeps - delay);
          end
        end
      end
      sweeps <= sweeps + 1;
    end
  end

  // SNAPSHOT SEQUENCE
  // Load known coefficients, capture them while constraints are in flight, clear them with a
  // pipeline restart, and restore the snapshot.
  logic [SnapTaps*SNAP_TAP_W+15:0] captured[Lanes];
  logic [Lanes-1:0] lane_active;
  int lane_width[Lanes];

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  task automatic wait_block_start();
    do @(negedge clk); while (!timebase.blk_start);
  endtask

  task automatic window_read(int row, int word, output logic [APB_DATA_W-1:0] data);
    int waited;
    win_addr = SNAP_ADDR_W'(8 * row + word);
    win_req  = 1'b1;
    waited   = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!win_ack && waited < 16);
    if (!win_ack || win_err) begin
      $display("[%0d] window read of row %0d word %0d failed", cycle, row, word);
      errors++;
    end
    data    = win_rdata;
    win_req = 1'b0;
    @(negedge clk);
  endtask

  task automatic read_records();
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [3*APB_DATA_W-1:0] unused_high;
      logic [SnapTaps*SNAP_TAP_W-1:0] taps;
      logic [APB_DATA_W-1:0] data;
      logic [4:0] exp;
      logic [7:0] extras;
      captured[lane] = '0;
      if (!lane_active[lane]) continue;
      for (int row = 0; row < 4; row++) begin
        for (int word = 0; word < 6; word++) begin
          window_read(4 * lane + row, word, data);
          taps[row*192+word*APB_DATA_W+:APB_DATA_W] = data;
        end
      end
      window_read(4 * lane, 6, data);
      exp = data[5:1];
      extras = '0;
      extras[6] = data[0];
      window_read(4 * lane + 1, 6, data);
      extras[5:2] = data[11:8];
      captured[lane] = {8'(signed'(exp)), extras, taps};
    end
  endtask

  // The loops of the capture check and the sweep comparison are kept as loops under Verilator.
  // Unrolled, they made one C++ function of over 370,000 lines, which took longer to compile
  // than any other part of the coverage run.
  task automatic check_capture();
    int fd;
    int worst;
    int lanes_checked;
    int extra_rows;
    worst = 0;
    lanes_checked = 0;
    extra_rows = 0;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < Lanes; lane++) begin
      int exp_got;
      int exp_want;
      logic [7:0] extras_got;
      logic [7:0] extras_want;
      if (!lane_active[lane]) continue;
      exp_got = int'($signed(captured[lane][SnapTaps*SNAP_TAP_W+8+:8]));
      exp_want = int'($signed(cap_expect_mem[lane][SnapTaps*SNAP_TAP_W+8+:8]));
      extras_got = captured[lane][SnapTaps*SNAP_TAP_W+:8];
      extras_want = cap_expect_mem[lane][SnapTaps*SNAP_TAP_W+:8];
      if (extras_want != '0) extra_rows++;
      lane_width[lane] = exp_got + 12;
      if (exp_got != exp_want || extras_got != extras_want) begin
        $display("capture lane %0d: exponent %0d, row shifts %h, model %0d, %h", lane, exp_got,
                 extras_got, exp_want, extras_want);
        errors++;
      end
      /*verilator unroll_disable*/
      // The model takes the taps from the exact coefficients, not from the capture IFFT's
      // words, so a tap may differ by one LSB of the record's scale, which is 2^extra LSB of a
      // row shifted extra bits further.
      for (int t = 0; t < SnapTaps; t++) begin
        int got;
        int want;
        int limit;
        got  = int'($signed(captured[lane][SNAP_TAP_W*t+:SNAP_TAP_W]));
        want = int'($signed(cap_expect_mem[lane][SNAP_TAP_W*t+:SNAP_TAP_W]));
        limit = 1 << int'(extras_want[2*(t/16)+:2]);
        if (magnitude(got - want) / limit > worst) worst = magnitude(got - want) / limit;
        if (magnitude(got - want) > limit) begin
          if (errors < MaxReport) begin
            $display("capture lane %0d tap %0d: %0d, model %0d", lane, t, got, want);
          end
          errors++;
        end
      end
      lanes_checked++;
    end
    $display("capture: %0d records, %0d with rows shifted further, worst tap difference %0d LSB of the record (limit 1)",
             lanes_checked, extra_rows, worst);
    if (extra_rows == 0) begin
      $display("capture: no record has a row shifted beyond the record");
      errors++;
    end
    fd = $fopen({dir, "/captured.hex"}, "w");
    /*verilator unroll_disable*/
    for (int lane = 0; lane < Lanes; lane++) begin
      $fdisplay(fd, "%0196h", captured[lane]);
    end
    $fclose(fd);
  endtask

  // Coefficients in the grabbed sweep against reference words, per lane in units of
  // 2^(w - 8) coefficient LSB (one LSB of the restore FFT output), or exactly for zero lanes.
  task automatic compare_sweep(string what, ref coef_word_t reference[NUM_SLOTS],
                               input real max_lsb, input real rms_lsb, input bit scaled);
    real worst_all;
    real rms_worst;
    worst_all = 0.0;
    rms_worst = 0.0;
    for (int lane = 0; lane < Lanes; lane++) begin
      real unit;
      real sum_sq;
      real worst;
      sum_sq = 0.0;
      worst  = 0.0;
      unit   = scaled ? 2.0 ** (lane_width[lane] - 8) : 1.0;
      /*verilator unroll_disable*/
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        for (int part = 0; part < 2; part++) begin
          int  got;
          int  want;
          real diff;
          got  = part ? int'(grab_mem[slot][lane].im) : int'(grab_mem[slot][lane].re);
          want = part ? int'(reference[slot][lane].im) : int'(reference[slot][lane].re);
          if (!lane_active[lane]) want = 0;
          diff = real'(magnitude(got - want)) / unit;
          sum_sq += diff * diff;
          if (diff > worst) worst = diff;
          if ((!lane_active[lane] && got != 0) || diff > max_lsb) begin
            if (errors < MaxReport) begin
              $display("%s lane %0d slot %0d part %0d: %0d, expected %0d", what, lane, slot, part,
                       got, want);
            end
            errors++;
          end
        end
      end
      if (worst > worst_all) worst_all = worst;
      if ($sqrt(sum_sq / (2 * NUM_SLOTS)) > rms_worst) rms_worst = $sqrt(sum_sq / (2 * NUM_SLOTS));
      if (lane_active[lane] && $sqrt(sum_sq / (2 * NUM_SLOTS)) > rms_lsb) begin
        $display("%s lane %0d: rms %0.2f over its limit %0.2f", what, lane,
                 $sqrt(sum_sq / (2 * NUM_SLOTS)), rms_lsb);
        errors++;
      end
    end
    $display("%s: worst %0.2f, worst lane rms %0.2f (limits %0.2f, %0.2f, %s)", what, worst_all,
             rms_worst, max_lsb, rms_lsb, scaled ? "LSB of the restore FFT" : "coefficient LSB");
  endtask

  // Power of the reference over that of the difference, per active lane in dB. The lowest
  // lane and the mean over lanes are printed, and the lowest is returned.
  task automatic agreement(input string what, ref coef_word_t got[NUM_SLOTS],
                           ref coef_word_t reference[NUM_SLOTS], output real lowest);
    real total;
    int  lanes;
    int  low_lane;
    lowest = 1000.0;
    total = 0.0;
    lanes = 0;
    low_lane = -1;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < Lanes; lane++) begin
      real signal;
      real noise;
      real db;
      if (!lane_active[lane]) continue;
      signal = 0.0;
      noise  = 0.0;
      /*verilator unroll_disable*/
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        real want_re;
        real want_im;
        real diff_re;
        real diff_im;
        want_re = real'(reference[slot][lane].re);
        want_im = real'(reference[slot][lane].im);
        diff_re = real'(got[slot][lane].re) - want_re;
        diff_im = real'(got[slot][lane].im) - want_im;
        signal += want_re * want_re + want_im * want_im;
        noise  += diff_re * diff_re + diff_im * diff_im;
      end
      db = (noise > 0.0) ? 10.0 * $log10(signal / noise) : 200.0;
      total += db;
      lanes++;
      if (db < lowest) begin
        lowest   = db;
        low_lane = lane;
      end
    end
    $display("agreement, %s: lowest %0.1f dB (lane %0d), mean %0.1f dB over %0d lanes", what,
             lowest, low_lane, total / real'(lanes), lanes);
  endtask

  // Capture jobs by block, counted where the store changes its job
  int cap_job_blocks = 0;
  int cap_pair_blocks = 0;
  snap_job_t cap_job_seen = '0;

  always @(negedge clk) begin
    if (snap_job != cap_job_seen && snap_job.capture) begin
      cap_job_blocks++;
      if (snap_job.capture_fft) cap_pair_blocks++;
    end
    cap_job_seen = snap_job;
  end

  // No constraint is launched and no sweep borrowed while the launches are held
  int held_launches = 0;

  always @(negedge clk) begin
    if (u_update.launch && ctl.con_hold) held_launches++;
    if (u_update.u_rot.borrow_o && ctl.con_hold) held_launches++;
  end

  // The second stream joins after five job blocks at 5G and two at 2.5G, or at once after a
  // capture lead. The last job block's
  // sweep starts in its cycle 55, the second stream enters the transform unit 12 cycles later,
  // its last kept point leaves 117 + 62 cycles after that, and the store needs a few cycles
  // for the last record and the header.
  localparam int CaptureEndMargin = 16;

  // Cycles from a restore request in block cycle 0 to the pass, by the snapshot store note: the
  // verify pass after 21 + 4 reads per record, the first load block in the next block cycle 60,
  // seven load blocks at 5G, and at 2.5G as many as the busiest stream has active lanes of its
  // own (lane % 8), then the pass at the end of the block whose sweep merges the last load
  // block, two blocks after that block's end at 5G and in it at 2.5G.
  function automatic int restore_pass_cycles();
    int records = 0;
    int per_stream[NUM_RES_STREAMS] = '{default: 0};
    int load_blocks = 0;
    int first_load = 60;
    for (int lane = 0; lane < Lanes; lane++) begin
      records += lane_active[lane];
      per_stream[lane%NUM_RES_STREAMS] += lane_active[lane];
    end
    foreach (per_stream[stream]) begin
      if (per_stream[stream] > load_blocks) load_blocks = per_stream[stream];
    end
    if (!rate_2g5) load_blocks = Lanes / NUM_RES_STREAMS;
    while (first_load <= 21 + 4 * records) first_load += period;
    return first_load + load_blocks * period - 60 + period - 1 + (rate_2g5 ? 0 : 2 * period);
  endfunction

  task automatic capture_schedule(input int records, output int job_blocks, output int pairs,
                                  output int limit);
    int join_blocks = (capture_lead != 0) ? 0 : (rate_2g5 ? 2 : 5);
    int single = (records < join_blocks) ? records : join_blocks;
    pairs      = (records - single) / 2;
    job_blocks = records - pairs;
    limit      = (job_blocks - 1) * period + 55 + 12 + 117 + 62 + CaptureEndMargin;
  endtask

  // A restore stopped while its set loads, as the sequencer stops it: the store's abort, and in
  // the next cycle IDLE with the transform paths handed back. The idle blocks that follow must
  // keep every assertion, and the next training starts with a pipeline restart. With
  // +abort_meets the first slot of an output spectrum (out) or of an error block (err) enters
  // in the cycle of restore_abort, which flushes the paths, and that block must still be
  // transformed. A stop in the cycle of the pass (+abort_phase=pass) finds every word merged,
  // so the whole set must stand in the coefficients.
  task automatic aborted_restore(ref coef_word_t zero_mem[NUM_SLOTS]);
    int waited;
    int late_merges;
    int met_epoch;
    int met_at;
    bit met;
    bit started;
    string phase;
    string expected_phase;
    ctl.echo_adapt = 1'b0;
    ctl.next_adapt = 1'b0;
    wait_block_start();
    ctl.state = ST_RESTORE;
    ctl.restore_paths = 1'b1;
    snap_restore = 1'b1;
    @(negedge clk);
    snap_restore = 1'b0;
    waited = 1;
    while (waited < abort_at) begin
      @(negedge clk);
      waited++;
      if ((snap_pass || snap_refuse) && waited < abort_at) begin
        $display("[%0d] restore ended %0d cycles in, before its stop at %0d", cycle, waited,
                 abort_at);
        errors++;
      end
    end
    // The test names the phase that its stop falls in, so that a changed schedule cannot turn
    // a stop in the load into one in the verify pass unnoticed.
    phase = "verify pass";
    if (u_snap.load_busy) phase = "load";
    if (snap_pass) phase = "pass";
    expected_phase = (abort_phase == "verify") ? "verify pass" : abort_phase;
    $display("[%0d] restore stopped %0d cycles after its request, in its %s", cycle, abort_at,
             phase);
    if (phase != expected_phase) begin
      $display("[%0d] the stop was meant for the %s", cycle, abort_phase);
      errors++;
    end
    if (phase == "pass" && !u_snap.ffe_load_o) begin
      $display("[%0d] no direct loads with the pass", cycle);
      errors++;
    end
    snap_abort = 1'b1;
    ctl.freeze = '1;
    @(negedge clk);
    snap_abort = 1'b0;
    ctl.state = ST_IDLE;
    ctl.restore_paths = 1'b0;
    ctl.restore_abort = 1'b1;
    met = 1'b0;
    if (abort_meets == "out") begin
      met = out_spec[0].valid && out_spec[0].first;
      met_epoch = int'(out_spec[0].tag.epoch);
    end else if (abort_meets == "err") begin
      met = u_xform.err_fft[0].valid && u_xform.err_fft[0].first;
      met_epoch = int'(u_xform.err_fft[0].tag.epoch);
    end
    met_at = cycle;
    if (abort_meets != "") begin
      $display("[%0d] first point of %s in the cycle of restore_abort: %0b, block cycle %0d",
               cycle, abort_meets, met, timebase.cycle);
      if (!met) errors++;
    end
    @(negedge clk);
    ctl.restore_abort = 1'b0;
    late_merges = 0;
    started = 1'b0;
    repeat (8 * period) begin
      @(negedge clk);
      if (snap_pass || snap_refuse || snap_busy) begin
        $display("[%0d] store still running after the abort", cycle);
        errors++;
        break;
      end
      if (u_update.restore != '0) late_merges++;
      if (met && !started && abort_meets == "out" && echo_est[0].valid && echo_est[0].first &&
          echo_est[0].tag.kind == XF_OUT_IFFT && int'(echo_est[0].tag.epoch) == met_epoch) begin
        started = 1'b1;
        $display("[%0d] its estimate left the output IFFT %0d cycles after the abort", cycle,
                 cycle - met_at);
      end
      if (met && !started && abort_meets == "err" && err_spec[0].valid && err_spec[0].first &&
          int'(err_spec[0].tag.epoch) == met_epoch) begin
        started = 1'b1;
        $display("[%0d] its error spectrum left the error FFT %0d cycles after the abort", cycle,
                 cycle - met_at);
      end
    end
    $display("[%0d] after the abort: %0d cycles with restore words merged", cycle, late_merges);
    if (late_merges != 0) errors++;
    if (met && !started) begin
      $display("[%0d] the block that entered with the abort was dropped", cycle);
      errors++;
    end
    if (phase == "pass") begin
      grab_sweep("after a stop in the cycle of the pass");
      compare_sweep("coefficients after a stop in the cycle of the pass", coef_mem, 12.0, 2.0,
                    1'b1);
    end
    ctl.freeze = '0;
    ctl.state = ST_ECHO;
    wait_block_start();
    ctl.pipe_restart = 1'b1;
    @(negedge clk);
    ctl.pipe_restart = 1'b0;
    grab_sweep("after the aborted restore");
    compare_sweep("coefficients after the aborted restore and a restart", zero_mem, 0.0, 0.0,
                  1'b0);
    repeat (4 * period) @(negedge clk);
  endtask

  int restart_slot;  // TX slot in the cycle of the pipeline restart, -1 for none
  int unsigned restart_at;

  // Writes from the restart to the first slot of the clearing sweep
  task automatic watch_restart_cut();
    int last_slot;
    int unsigned last_at;
    last_slot = -1;
    last_at = 0;
    forever begin
      @(negedge clk);
      if (update_wr_valid && update_wr_slot == '0) break;
      if (update_wr_valid) begin
        last_slot = int'(update_wr_slot);
        last_at = cycle;
      end
    end
    if (last_slot < 0) begin
      $display("[%0d] restart with TX slot %0d: no slot of a cut sweep written", cycle,
               restart_slot);
    end else begin
      $display("[%0d] restart with TX slot %0d: last slot of the cut sweep written %0d, %0d cycles after the restart",
               cycle, restart_slot, last_slot, last_at - restart_at);
    end
    if (last_slot != restart_slot || (restart_slot >= 0 && last_at - restart_at != 5)) begin
      $display("[%0d] the sweep cut by the restart did not end at the slot of the restart cycle",
               cycle);
      errors++;
    end
  endtask

  task automatic snap_sequence();
    real low_round;
    real low_taps;
    real low_fft;
    int waited;
    int rc;
    int records = 0;
    int job_blocks;
    int pairs;
    int limit;
    int swept;
    string command;
    coef_word_t zero_mem[NUM_SLOTS];
    for (int slot = 0; slot < NUM_SLOTS; slot++) zero_mem[slot] = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_active[lane] = cap_expect_mem[lane] != '0;
      lane_width[lane]  = 20;
      records += lane_active[lane];
    end
    capture_schedule(records, job_blocks, pairs, limit);

    // The snapshot run adapts with silent TX, so the gradient is zero and only the constraints
    // change the loaded coefficients. The load bypasses the update, which scales a constraint
    // launch by the words it wrote itself, so adaptation starts after the load sweep.
    do @(negedge clk); while (coef_writes < (load_sweep + 1) * NUM_SLOTS);
    ctl.echo_adapt = 1'b1;
    ctl.next_adapt = 1'b1;

    // Capture at a block boundary with constraints in flight (R6), or after a lead of blocks
    // without launches, held as the sequencer does through the boundary block
    do @(negedge clk);
    while (coef_writes < (load_sweep + CaptureAfter - capture_lead) * NUM_SLOTS);
    wait_block_start();
    if (capture_lead != 0) begin
      ctl.con_hold = 1'b1;
      repeat (capture_lead) wait_block_start();
    end else if (u_update.in_flight == '0) begin
      $display("[%0d] no constraint in flight at the capture boundary", cycle);
      errors++;
    end
    snap_capture = 1'b1;
    ctl.freeze   = '1;
    cap_job_blocks = 0;
    cap_pair_blocks = 0;
    @(negedge clk);
    snap_capture = 1'b0;
    waited = 0;
    swept = 0;
    while (!snap_done && waited < 80 * period) begin
      @(negedge clk);
      waited++;
      if (timebase.blk_start) ctl.con_hold = 1'b0;
      if (swept == 0 && u_snap.swept_o) swept = waited + 1;
    end
    ctl.con_hold = 1'b0;
    // Every constraint launched before the boundary must have been merged by now, because
    // none is launched during a capture.
    if (u_update.in_flight != '0) begin
      $display("[%0d] constraints still in flight after the capture: %h", cycle,
               u_update.in_flight);
      errors++;
    end
    @(negedge clk);
    ctl.freeze = '0;
    if (waited >= 80 * period || !snap_valid) begin
      $display("[%0d] capture did not complete (done %0b valid %0b)", cycle, snap_done, snap_valid);
      errors++;
    end
    $display("[%0d] capture done after %0d cycles, %0.2f blocks (limit %0d cycles)", cycle,
             waited + 1, real'(waited + 1) / real'(period), limit);
    $display("capture: %0d jobs in %0d blocks, %0d of them with two (expected %0d and %0d)",
             records, cap_job_blocks, cap_pair_blocks, job_blocks, pairs);
    if (cap_job_blocks != job_blocks || cap_pair_blocks != pairs) begin
      $display("capture: job schedule differs");
      errors++;
    end
    if (waited + 1 > limit) begin
      $display("capture: longer than its schedule allows");
      errors++;
    end
    // The loops may adapt again from the block after the last job block
    $display("capture: every sweep passed after %0d cycles, %0.2f blocks (expected %0d)", swept,
             real'(swept) / real'(period), job_blocks * period);
    if (swept != job_blocks * period) begin
      $display("capture: sweeps passed at the wrong cycle");
      errors++;
    end
    if (held_launches != 0) begin
      $display("capture: %0d launches or borrows while held", held_launches);
      errors++;
    end

    // Coefficients unchanged by the capture
    repeat (2 * period) @(negedge clk);
    grab_sweep("after capture");
    compare_sweep("coefficients after capture", coef_mem, real'(R6Tolerance), real'(R6Tolerance),
                  1'b0);
    held_mem = grab_mem;

    read_records();
    check_capture();

    // Clearing sweep of the restart. At 5G the restart meets slot 9 of a sweep, which the
    // update takes like any other, and the transform unit's flush ends the TX stream after it,
    // so no later slot of that sweep is written before the clearing sweep.
    wait_block_start();
    restart_slot = tx_spec[0].valid ? int'(tx_spec[0].idx) : -1;
    restart_at = cycle;
    ctl.pipe_restart = 1'b1;
    fork
      watch_restart_cut();
    join_none
    @(negedge clk);
    ctl.pipe_restart = 1'b0;
    grab_sweep("after restart");
    compare_sweep("coefficients after restart", zero_mem, 0.0, 0.0, 1'b0);
    if (abort_at != 0) aborted_restore(zero_mem);

    // Restore
    ctl.echo_adapt = 1'b0;
    ctl.next_adapt = 1'b0;
    wait_block_start();
    ctl.state    = ST_RESTORE;
    ctl.restore_paths = 1'b1;
    snap_restore = 1'b1;
    @(negedge clk);
    snap_restore = 1'b0;
    waited = 0;
    while (!snap_pass && !snap_refuse && waited < 40 * period) begin
      @(negedge clk);
      waited++;
    end
    if (!snap_pass) begin
      $display("[%0d] restore gave no pass (refuse %0b)", cycle, snap_refuse);
      errors++;
    end
    $display("[%0d] restore passed after %0d cycles", cycle, waited + 1);
    if (snap_pass && waited + 1 != restore_pass_cycles()) begin
      $display("restore: pass after %0d cycles, the load schedule gives %0d", waited + 1,
               restore_pass_cycles());
      errors++;
    end
    ctl.state = ST_DATA;
    ctl.restore_paths = 1'b0;
    command = $sformatf(
        "python3 dv/unit/canceller/chain_vectors.py --scenario snap --blocks 1 --out %s --restore %s/captured.hex",
        dir,
        dir
    );
    rc = $system(command);
    if (rc != 0) $fatal(1, "restore model failed: %s", command);
    $readmemh({dir, "/restore_expect.hex"}, restore_expect_mem);
    grab_sweep("after restore");
    compare_sweep("restore against the model", restore_expect_mem, 6.0, 1.5, 1'b1);
    compare_sweep("round trip", coef_mem, 12.0, 2.0, 1'b1);

    // Where the round trip loses: the stored taps, or the restore FFT's output step
    agreement("restored against held", grab_mem, held_mem, low_round);
    agreement("exact transform of the stored taps against held", restore_expect_mem, held_mem,
              low_taps);
    agreement("restored against the exact transform of the stored taps", grab_mem,
              restore_expect_mem, low_fft);
    // In a lane whose taps sit near the coefficient word's LSB the grid itself sets the floor,
    // so the restore may lose more than the taps there as long as that lane's coefficients are
    // nowhere more than one LSB from the exact transform rounded to the grid.
    if (low_fft < low_taps) begin
      int coarse;
      coarse = restore_coarse_lanes(grab_mem, restore_expect_mem, held_mem);
      $display("round trip: the restore transform loses more than the 12-bit taps (%0.1f dB, %0.1f dB), %0d lanes off the grid's rounding",
               low_fft, low_taps, coarse);
      if (coarse != 0) errors++;
    end
  endtask

  // Lanes where the restore step loses more than the stored taps and some restored part is more
  // than one LSB from the exact transform on the grid
  function automatic int restore_coarse_lanes(ref coef_word_t got[NUM_SLOTS],
                                              ref coef_word_t exact[NUM_SLOTS],
                                              ref coef_word_t held[NUM_SLOTS]);
    int coarse;
    coarse = 0;
    /*verilator unroll_disable*/
    for (int lane = 0; lane < Lanes; lane++) begin
      real step_noise;
      real taps_noise;
      int worst;
      int diff;
      if (!lane_active[lane]) continue;
      step_noise = 0.0;
      taps_noise = 0.0;
      worst = 0;
      /*verilator unroll_disable*/
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        diff = int'(got[slot][lane].re) - int'(exact[slot][lane].re);
        step_noise += real'(diff) * real'(diff);
        if (diff < 0) diff = -diff;
        if (diff > worst) worst = diff;
        diff = int'(got[slot][lane].im) - int'(exact[slot][lane].im);
        step_noise += real'(diff) * real'(diff);
        if (diff < 0) diff = -diff;
        if (diff > worst) worst = diff;
        diff = int'(exact[slot][lane].re) - int'(held[slot][lane].re);
        taps_noise += real'(diff) * real'(diff);
        diff = int'(exact[slot][lane].im) - int'(held[slot][lane].im);
        taps_noise += real'(diff) * real'(diff);
      end
      if (step_noise > taps_noise) begin
        $display("round trip: lane %0d restore step %0.1f, taps %0.1f (squared LSB), largest step %0d LSB",
                 lane, step_noise, taps_noise, worst);
        if (worst > 1) coarse++;
      end
    end
    return coarse;
  endfunction

  // FFE QUADRANTS
  // The update's quadrant table against numpy.angle of the FFE response, except where the
  // gain is tiny or the phase is within 2 degrees of a boundary.
  task automatic check_quadrants();
    int checked;
    checked = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!u_update.quad_valid[p]) begin
        $display("data: pair %0d has no valid quadrants", p);
        errors++;
      end
      for (int entry = 0; entry <= NUM_SLOTS; entry++) begin
        logic [3:0] want;
        logic [1:0] got;
        want = quad_expect_mem[p*(NUM_SLOTS+1)+entry];
        got  = u_update.quad[p][entry];
        if (want == 4'hF) continue;
        checked++;
        if (got != want[1:0]) begin
          $display("data: pair %0d entry %0d quadrant %0d, expected %0d", p, entry, got, want);
          errors++;
        end
      end
    end
    $display("data: %0d FFE quadrants checked", checked);
    if (checked < NUM_PAIRS * NUM_SLOTS * 3 / 4) begin
      $display("data: too few quadrants checked");
      errors++;
    end
  endtask

  // SEQUENCE
  initial begin
    string command;
    string rate_name;
    int rc;
    real final_db;
    real start_band_db;
    real final_band_db;
    real final_echo_db;
    real model_db;
    real model_echo_db;
    rst_n = 1'b0;
    timebase = '0;
    ctl = '0;
    tx = '0;
    tx_valid = 1'b0;
    rx = '0;
    rx_valid = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "conv";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 40;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rate_2g5 = $test$plusargs("rate_2g5");
    if (!$value$plusargs("channel=%s", channel)) channel = "ref100m";
    if (!$value$plusargs("gears=%s", gear_text)) gear_text = "";
    if (!$value$plusargs("target_db=%d", target_db_x100)) target_db_x100 = 0;
    else target_db_x100 *= 100;
    if (!$value$plusargs("ffe=%s", ffe_shape)) ffe_shape = "dc";
    if (!$value$plusargs("snap_parts=%d", snap_parts)) snap_parts = 0;
    capture_lead = 0;
    if ($test$plusargs("capture_lead")) capture_lead = rate_2g5 ? 2 : 5;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("abort_phase=%s", abort_phase)) abort_phase = "load";
    if (!$value$plusargs("abort_meets=%s", abort_meets)) abort_meets = "";
    // A conditional of two string literals is padded to the longer one by some tools.
    rate_name = "5g";
    if (rate_2g5) rate_name = "2g5";
    dir = $sformatf("build/canceller/chain_%s_%s_%s_%0d", scenario, channel, rate_name, seed);
    if (scenario == "data") dir = {dir, "_", ffe_shape};
    if (snap_parts != 0) dir = $sformatf("%s_parts%0d", dir, snap_parts);
    command = $sformatf(
        "python3 dv/unit/canceller/chain_vectors.py --scenario %s --rate %s --blocks %0d --seed %0d --out %s --channel %s",
        scenario,
        rate_name,
        blocks,
        seed,
        dir,
        channel
    );
    if (gear_text != "") command = {command, " --gears ", gear_text};
    if (scenario == "data") command = {command, " --ffe ", ffe_shape};
    if (snap_parts != 0) command = $sformatf("%s --snap-parts %0d", command, snap_parts);
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed: %s", command);
    if (blocks > MaxBlocks) $fatal(1, "%0d blocks, at most %0d", blocks, MaxBlocks);
    $readmemh({dir, "/tx.hex"}, tx_mem);
    $readmemh({dir, "/rx.hex"}, rx_mem);
    load_sweep = read_param({dir, "/params.txt"}, "load_sweep", -1);
    check_from = read_param({dir, "/params.txt"}, "check_from", blocks);
    model_db_x100 = read_param({dir, "/params.txt"}, "model_db_x100", 0);
    step_shift = read_param({dir, "/params.txt"}, "step_shift", 0);
    settle_db = read_param({dir, "/params.txt"}, "settle_db", 16);
    model_echo_db_x100 = read_param({dir, "/params.txt"}, "model_echo_db_x100", 0);
    gears = read_param({dir, "/params.txt"}, "gears", 0);
    if (gears > MaxGears) $fatal(1, "%0d gears, at most %0d", gears, MaxGears);
    for (int g = 0; g < gears; g++) begin
      gear_block[g] = read_param({dir, "/params.txt"}, $sformatf("gear%0d_block", g), -1);
      gear_shift[g] = read_param({dir, "/params.txt"}, $sformatf("gear%0d_shift", g), -1);
    end
    if (scenario == "train") begin
      $readmemh({dir, "/expect.hex"}, expect_mem);
    end
    if (scenario == "conv") begin
      $readmemh({dir, "/coef.hex"}, coef_mem);
      $readmemh({dir, "/expect.hex"}, expect_mem);
    end
    if (scenario == "snap") begin
      $readmemh({dir, "/coef.hex"}, coef_mem);
      $readmemh({dir, "/cap_expect.hex"}, cap_expect_mem);
    end
    ffe_taps = '0;
    if (scenario == "data") begin
      $readmemh({dir, "/coef.hex"}, coef_mem);
      $readmemh({dir, "/expect.hex"}, expect_mem);
      $readmemh({dir, "/ffe.hex"}, ffe_mem);
      $readmemh({dir, "/quad_expect.hex"}, quad_expect_mem);
      for (int p = 0; p < NUM_PAIRS; p++) ffe_taps[p] = ffe_mem[p];
      band_lo = read_param({dir, "/params.txt"}, "band_lo", -1);
      band_hi = read_param({dir, "/params.txt"}, "band_hi", -2);
      model_band_db_x100 = read_param({dir, "/params.txt"}, "model_band_db_x100", 0);
      rise_db_x100 = read_param({dir, "/params.txt"}, "rise_db_x100", 0);
      if (band_lo < 0 || band_hi < band_lo || rise_db_x100 <= 0) begin
        $fatal(1, "data scenario parameters missing from %s/params.txt", dir);
      end
    end
    period         = rate_2g5 ? 2 * BLOCK_LEN : BLOCK_LEN;
    delay          = rate_2g5 ? UPDATE_DELAY_2G5 : UPDATE_DELAY_5G;

    ctl.state      = ST_ECHO;
    ctl.rate       = rate_2g5 ? RATE_2G5 : RATE_5G;
    ctl.echo_parts = 4'(read_param({dir, "/params.txt"}, "echo_parts", 8));
    ctl.err_src    = ERR_CANCELLED;
    if (scenario == "data") begin
      ctl.state   = ST_DATA;
      ctl.err_src = ERR_SLICER;
    end
    ctl.echo_adapt = scenario == "train";
    ctl.next_adapt = scenario == "train";
    ctl.mu_echo    = 5'(step_shift);
    ctl.mu_next    = 5'(step_shift);

    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    if (scenario == "snap") begin
      fork
        snap_sequence();
        begin
          repeat (blocks * period) @(posedge clk);
          $display("watchdog: snapshot sequence not done after %0d cycles", blocks * period);
          errors++;
        end
      join_any
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED (%0d errors)", errors);
        $fatal(1);
      end
    end

    // Data mode tracks from the loaded coefficients, from the sweep after the load.
    if (scenario == "data") begin
      fork
        begin
          wait (coef_writes >= (load_sweep + 1) * NUM_SLOTS);
          @(negedge clk);
          ctl.echo_adapt = 1'b1;
          ctl.next_adapt = 1'b1;
        end
      join_none
    end

    // Step changes take effect from the sweep of their block, as in the model.
    fork
      for (int g = 0; g < gears; g++) begin
        wait (sweeps == gear_block[g]);
        @(negedge clk);
        ctl.mu_echo = 5'(gear_shift[g]);
        ctl.mu_next = 5'(gear_shift[g]);
      end
    join_none

    // Run every block, then drain the pipeline.
    fork
      wait (cycle >= blocks * period + DrainCycles);
      begin
        repeat (blocks * period + 4 * DrainCycles) @(posedge clk);
        $display("watchdog: no end after %0d cycles", blocks * period + 4 * DrainCycles);
        errors++;
      end
    join_any

    if (r_count != blocks * BLOCK_LEN) begin
      $display("%0d cancelled samples, expected %0d", r_count, blocks * BLOCK_LEN);
      errors++;
    end
    if (sweeps_missed != 0 || sweeps_matched < blocks - delay - 2) begin
      $display("error block per sweep: %0d matched, %0d missed", sweeps_matched, sweeps_missed);
      errors++;
    end

    if (scenario == "conv") begin
      if (checks < (blocks - check_from) * BLOCK_LEN * NUM_PAIRS) begin
        $display("only %0d checks", checks);
        errors++;
      end
      $display("conv: %0d samples checked, worst %0.2f, rms %0.3f in 1/16 ADC LSB (limit %0d)",
               checks, worst, $sqrt(sum_sq / ((checks > 0) ? checks : 1)), Tolerance);
    end else begin
      final_db = 0.0;
      final_echo_db = 0.0;
      for (int b = blocks - settle_db; b < blocks; b++) begin
        final_db += block_db[b] / settle_db;
        final_echo_db += block_echo_db[b] / settle_db;
      end
      model_db = model_db_x100 / 100.0;
      model_echo_db = model_echo_db_x100 / 100.0;
      for (int b = 0; b < blocks; b += blocks / 8) begin
        $display("block %0d: cancellation %0.1f dB, %0.1f dB of the echo and NEXT", b, block_db[b],
                 block_echo_db[b]);
      end
      $display("train: %0.1f dB over the last %0d blocks, model %0.1f dB (margin %0.1f dB)",
               final_db, settle_db, model_db, DbMargin);
      $display("train: %0.1f dB of the echo and NEXT, model %0.1f dB", final_echo_db,
               model_echo_db);
      if (final_db < model_db - DbMargin || final_echo_db < model_echo_db - DbMargin) begin
        errors++;
      end
      if (target_db_x100 > 0 && final_echo_db < target_db_x100 / 100.0) begin
        $display("train: %0.1f dB of the echo and NEXT is below the %0.1f dB target",
                 final_echo_db, target_db_x100 / 100.0);
        errors++;
      end
    end
    if (scenario == "data") begin
      real sum_left;
      real sum_xt;
      sum_left = 0.0;
      sum_xt   = 0.0;
      for (int b = check_from; b < check_from + settle_db; b++) begin
        sum_left += band_left[b];
        sum_xt += band_xt[b];
      end
      start_band_db = 10.0 * $log10(sum_xt / ((sum_left > 0.0) ? sum_left : 1.0e-30));
      sum_left = 0.0;
      sum_xt = 0.0;
      for (int b = blocks - settle_db; b < blocks; b++) begin
        sum_left += band_left[b];
        sum_xt += band_xt[b];
      end
      final_band_db = 10.0 * $log10(sum_xt / ((sum_left > 0.0) ? sum_left : 1.0e-30));
      $display("data: bins %0d..%0d from %0.1f dB (blocks %0d to %0d) to %0.1f dB, model %0.1f dB",
               band_lo, band_hi, start_band_db, check_from, check_from + settle_db - 1,
               final_band_db, model_band_db_x100 / 100.0);
      if (final_band_db < model_band_db_x100 / 100.0 - DbMargin) begin
        $display("data: band cancellation more than %0.1f dB below the model", DbMargin);
        errors++;
      end
      if (final_band_db < start_band_db + rise_db_x100 / 100.0) begin
        $display("data: band cancellation rose by less than %0.1f dB", rise_db_x100 / 100.0);
        errors++;
      end
      check_quadrants();
    end
    $display("%0d sweeps with their error block, %0d without", sweeps_matched, sweeps_missed);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule

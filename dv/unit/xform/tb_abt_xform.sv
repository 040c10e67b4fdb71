// Transform unit bench: every path, staging, constraint, capture and restore, at either rate.
`timescale 1ns / 1ps

module tb_abt_xform;
  import abt_pkg::*;
  import abt_xform_pkg::out_stream_t;
  import abt_xform_pkg::OUT_SPEC_W;

  localparam int unsigned MaxBlocks = 32;
  localparam int unsigned MaxRecords = 320;
  localparam int unsigned Ports = 6;
  localparam int unsigned Lanes = 8;
  localparam int unsigned ErrPhase = 20;
  localparam int unsigned OutPhase = 2;
  localparam int unsigned ConPhase = 30;
  localparam int unsigned ResPhase = 10;
  localparam int unsigned CapFftDelay = 7;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int PortEcho = 1;
  localparam int PortCon = 3;
  localparam int ConShiftMax = 15;
  localparam string PortName[Ports] = '{"tx_spec", "echo_est", "err_spec", "con", "cap", "res"};

  // PLUSARGS
  int   seed;
  bit   rate_2g5;
  int   block_cycles;
  real  tol_max;
  real  tol_rms;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // DUT
  timebase_t                                   timebase;
  ctl_t                                        ctl;
  snap_job_t                                   snap_job;
  logic       [      NUM_PAIRS-1:0][DAC_W-1:0] tx;
  logic                                        tx_valid;
  logic       [      NUM_PAIRS-1:0][ERR_W-1:0] err;
  logic                                        err_valid;
  logic                                        err_first;
  logic       [    TAG_EPOCH_W-1:0]            err_epoch;
  out_stream_t [     NUM_PAIRS-1:0]            out_spec;
  xf_stream_t                                  con_in;
  xf_stream_t                                  cap_in;
  xf_stream_t                                  cap_fft_in;
  xf_stream_t [NUM_RES_STREAMS-1:0]            res_in;
  xf_stream_t [      NUM_PAIRS-1:0]            tx_spec;
  xf_stream_t [      NUM_PAIRS-1:0]            echo_est;
  xf_stream_t [      NUM_PAIRS-1:0]            err_spec;
  xf_stream_t                                  con_out;
  xf_stream_t                                  cap_out;
  xf_stream_t [NUM_RES_STREAMS-1:0]            res_out;

  abt_xform dut (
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
      .con_i      (con_in),
      .cap_i      (cap_in),
      .cap_fft_i  (cap_fft_in),
      .ffe_i      ('0),
      .res_i      (res_in),
      .tx_spec_o  (tx_spec),
      .echo_est_o (echo_est),
      .err_spec_o (err_spec),
      .con_o      (con_out),
      .cap_o      (cap_out),
      .res_o      (res_out)
  );

  // STIMULUS STORE
  int num_blocks;
  int epoch0;
  bit has_err[MaxBlocks];
  bit has_out[MaxBlocks];
  bit has_con[MaxBlocks];
  bit has_cap[MaxBlocks];
  bit has_cap2[MaxBlocks];
  bit has_res[MaxBlocks];
  bit in_restore[MaxBlocks];
  int codes[MaxBlocks][NUM_PAIRS][BLOCK_LEN];
  int err_val[MaxBlocks][NUM_PAIRS][BLOCK_LEN];
  int err_tag[MaxBlocks];
  int out_exp[MaxBlocks][NUM_PAIRS];
  int out_re[MaxBlocks][NUM_PAIRS][NUM_SLOTS];
  int out_im[MaxBlocks][NUM_PAIRS][NUM_SLOTS];
  int p12_exp[MaxBlocks];
  int p12_pair[MaxBlocks];
  int p12_part[MaxBlocks];
  int p12_epoch[MaxBlocks];
  int p12_re[MaxBlocks][NUM_SLOTS];
  int p12_im[MaxBlocks][NUM_SLOTS];
  int p13_exp[MaxBlocks];
  int p13_pair[MaxBlocks];
  int p13_part[MaxBlocks];
  int p13_epoch[MaxBlocks];
  int p13_re[MaxBlocks][NUM_SLOTS];
  int p13_im[MaxBlocks][NUM_SLOTS];
  int res_exp[MaxBlocks][NUM_RES_STREAMS];
  int res_epoch[MaxBlocks][NUM_RES_STREAMS];
  int res_re[MaxBlocks][NUM_RES_STREAMS][NUM_SLOTS/2];
  int res_im[MaxBlocks][NUM_RES_STREAMS][NUM_SLOTS/2];

  task automatic read_words(int fd, output int re[NUM_SLOTS], output int im[NUM_SLOTS],
                            input int n);
    int rc;
    for (int i = 0; i < n; i++) begin
      rc = $fscanf(fd, "%d %d", re[i], im[i]);
      if (rc != 2) $fatal(1, "stimulus file ends early");
    end
  endtask

  task automatic read_stimulus(string path);
    int fd;
    int rc;
    string word;
    int re[NUM_SLOTS];
    int im[NUM_SLOTS];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    rc = $fscanf(fd, "%s %d %d", word, num_blocks, epoch0);
    if (rc != 3 || num_blocks > MaxBlocks) $fatal(1, "bad stimulus header");
    for (int b = 0; b < num_blocks; b++) begin
      rc = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d",
          word,
          has_err[b],
          has_out[b],
          has_con[b],
          has_cap[b],
          has_res[b],
          in_restore[b],
          has_cap2[b]
      );
      if (rc != 8) $fatal(1, "bad block line %0d", b);
      for (int p = 0; p < NUM_PAIRS; p++)
      for (int i = 0; i < BLOCK_LEN; i++) rc = $fscanf(fd, "%d", codes[b][p][i]);
      if (has_err[b]) begin
        rc = $fscanf(fd, "%d", err_tag[b]);
        for (int p = 0; p < NUM_PAIRS; p++)
        for (int i = 0; i < BLOCK_LEN; i++) rc = $fscanf(fd, "%d", err_val[b][p][i]);
      end
      if (has_out[b]) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          rc = $fscanf(fd, "%d", out_exp[b][p]);
          read_words(fd, re, im, NUM_SLOTS);
          out_re[b][p] = re;
          out_im[b][p] = im;
        end
      end
      if (has_con[b] || has_cap[b]) begin
        rc = $fscanf(fd, "%d %d %d %d", p12_exp[b], p12_pair[b], p12_part[b], p12_epoch[b]);
        read_words(fd, re, im, NUM_SLOTS);
        p12_re[b] = re;
        p12_im[b] = im;
      end
      if (has_cap2[b]) begin
        rc = $fscanf(fd, "%d %d %d %d", p13_exp[b], p13_pair[b], p13_part[b], p13_epoch[b]);
        read_words(fd, re, im, NUM_SLOTS);
        p13_re[b] = re;
        p13_im[b] = im;
      end
      if (has_res[b]) begin
        for (int s = 0; s < NUM_RES_STREAMS; s++) begin
          rc = $fscanf(fd, "%d %d", res_exp[b][s], res_epoch[b][s]);
          read_words(fd, re, im, NUM_SLOTS / 2);
          for (int i = 0; i < NUM_SLOTS / 2; i++) begin
            res_re[b][s][i] = re[i];
            res_im[b][s][i] = im[i];
          end
        end
      end
    end
    $fclose(fd);
  endtask

  // EXPECTED RECORDS
  int num_records;
  int rec_port[MaxRecords];
  int rec_lane[MaxRecords];
  int rec_epoch[MaxRecords];
  int rec_kind[MaxRecords];
  int rec_exp[MaxRecords];
  int rec_points[MaxRecords];
  real rec_re[MaxRecords][NUM_SLOTS];
  real rec_im[MaxRecords][NUM_SLOTS];
  int queue[Ports][Lanes][$];

  task automatic read_expected(string path);
    int fd;
    int rc;
    int index;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    rc = $fscanf(fd, "%s %d", word, num_records);
    if (rc != 2 || num_records > MaxRecords) $fatal(1, "bad expectation header");
    for (int r = 0; r < num_records; r++) begin
      rc = $fscanf(
          fd,
          "%s %d %d %d %d %d %d",
          word,
          rec_port[r],
          rec_lane[r],
          rec_epoch[r],
          rec_kind[r],
          rec_exp[r],
          rec_points[r]
      );
      if (rc != 7) $fatal(1, "bad record %0d", r);
      for (int i = 0; i < rec_points[r]; i++) begin
        rc = $fscanf(fd, "%d %f %f", index, rec_re[r][i], rec_im[r][i]);
        if (rc != 3 || index != i) $fatal(1, "bad point in record %0d", r);
      end
      queue[rec_port[r]][rec_lane[r]].push_back(r);
    end
    $fclose(fd);
  endtask

  // DRIVER
  int cycle;

  function automatic xf_stream_t word(bit first, int idx, bit last, int re, int im, int exp,
                                      xf_kind_e kind, int pair, int part, int epoch);
    xf_stream_t s;
    s = '0;
    s.valid = 1'b1;
    s.first = first;
    s.last = last;
    s.idx = SLOT_W'(idx);
    s.data.re = XF_W'(re);
    s.data.im = XF_W'(im);
    s.exp = XF_EXP_W'(exp);
    s.tag.kind = kind;
    s.tag.pair = PAIR_W'(pair);
    s.tag.part = PART_W'(part);
    s.tag.epoch = TAG_EPOCH_W'(epoch);
    return s;
  endfunction

  // The output spectra carry the filter bank's 18-bit word.
  function automatic out_stream_t out_word(bit first, int idx, bit last, int re, int im, int exp,
                                           int pair, int epoch);
    out_stream_t s;
    s = '0;
    s.valid = 1'b1;
    s.first = first;
    s.last = last;
    s.idx = SLOT_W'(idx);
    s.data.re = OUT_SPEC_W'(re);
    s.data.im = OUT_SPEC_W'(im);
    s.exp = XF_EXP_W'(exp);
    s.tag.kind = XF_OUT_IFFT;
    s.tag.pair = PAIR_W'(pair);
    s.tag.epoch = TAG_EPOCH_W'(epoch);
    return s;
  endfunction

  always @(posedge clk) begin
    int b;
    int c;
    int jb;
    int k;
    if (rst_n) begin
      // At 2.5G a symbol comes in every second cycle and a block lasts 128 cycles, while
      // the spectral streams still carry one point per cycle.
      b = cycle / block_cycles;
      c = cycle % block_cycles;
      timebase.sym_en    <= !rate_2g5 || (c % 2 == 0);
      timebase.blk_start <= (c == 0);
      timebase.cycle     <= CYCLE_W'(c);
      timebase.epoch     <= EPOCH_W'(epoch0 + b);
      timebase.rate      <= rate_2g5 ? RATE_2G5 : RATE_5G;
      ctl.state          <= (b >= num_blocks || in_restore[b]) ? ST_RESTORE : ST_DATA;
      ctl.restore_paths  <= b >= num_blocks || in_restore[b];

      tx_valid           <= (b < num_blocks) && (!rate_2g5 || (c % 2 == 0));
      for (int p = 0; p < NUM_PAIRS; p++)
      tx[p] <= DAC_W'((b < num_blocks) ? codes[b][p][rate_2g5?c/2 : c] : 0);

      // errors, 64 samples from ErrPhase, one per symbol
      jb = (cycle - ErrPhase) / block_cycles;
      k  = (cycle - ErrPhase) % block_cycles;
      if (rate_2g5) begin
        if (k % 2 != 0) k = -1;
        else k = k / 2;
      end
      if (cycle >= ErrPhase && jb < num_blocks && has_err[jb] && k >= 0) begin
        err_valid <= 1'b1;
        err_first <= (k == 0);
        err_epoch <= TAG_EPOCH_W'(err_tag[jb]);
        for (int p = 0; p < NUM_PAIRS; p++) err[p] <= ERR_W'(err_val[jb][p][k]);
      end else begin
        err_valid <= 1'b0;
        err_first <= 1'b0;
        err_epoch <= '0;
        err <= '0;
      end

      // output spectra
      jb = (cycle - OutPhase) / block_cycles;
      k  = (cycle - OutPhase) % block_cycles;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (cycle >= OutPhase && jb < num_blocks && has_out[jb] && k < NUM_SLOTS) begin
          out_spec[p] <= out_word(
              k == 0,
              k,
              k == NUM_SLOTS - 1,
              out_re[jb][p][k],
              out_im[jb][p][k],
              out_exp[jb][p],
              p,
              epoch0 + jb
          );
        end else begin
          out_spec[p] <= '0;
        end
      end

      // constraint or capture on path 12
      jb = (cycle - ConPhase) / block_cycles;
      k  = (cycle - ConPhase) % block_cycles;
      con_in <= '0;
      cap_in <= '0;
      if (cycle >= ConPhase && jb < num_blocks && has_con[jb] && k < NUM_SLOTS) begin
        con_in <= word(
            k == 0,
            k,
            k == NUM_SLOTS - 1,
            p12_re[jb][k],
            p12_im[jb][k],
            p12_exp[jb],
            XF_CON_IFFT,
            p12_pair[jb],
            p12_part[jb],
            p12_epoch[jb]
        );
      end
      if (cycle >= ConPhase && jb < num_blocks && has_cap[jb] && k < NUM_SLOTS) begin
        cap_in <= word(
            k == 0,
            k,
            k == NUM_SLOTS - 1,
            p12_re[jb][k],
            p12_im[jb][k],
            p12_exp[jb],
            XF_CAP_IFFT,
            p12_pair[jb],
            p12_part[jb],
            p12_epoch[jb]
        );
      end

      // second capture on path 13, seven cycles behind path 12
      jb = (cycle - ConPhase - CapFftDelay) / block_cycles;
      k  = (cycle - ConPhase - CapFftDelay) % block_cycles;
      cap_fft_in <= '0;
      if (cycle >= ConPhase + CapFftDelay && jb < num_blocks && has_cap2[jb] && k < NUM_SLOTS)
      begin
        cap_fft_in <= word(
            k == 0,
            k,
            k == NUM_SLOTS - 1,
            p13_re[jb][k],
            p13_im[jb][k],
            p13_exp[jb],
            XF_CAP_IFFT,
            p13_pair[jb],
            p13_part[jb],
            p13_epoch[jb]
        );
      end

      // restore, 32 points from ResPhase
      jb = (cycle - ResPhase) / block_cycles;
      k  = (cycle - ResPhase) % block_cycles;
      for (int s = 0; s < NUM_RES_STREAMS; s++) begin
        if (cycle >= ResPhase && jb < num_blocks && has_res[jb] && k < NUM_SLOTS / 2) begin
          res_in[s] <= word(
              k == 0,
              k,
              k == NUM_SLOTS / 2 - 1,
              res_re[jb][s][k],
              res_im[jb][s][k],
              res_exp[jb][s],
              XF_RES_FFT,
              s % NUM_PAIRS,
              s,
              res_epoch[jb][s]
          );
        end else begin
          res_in[s] <= '0;
        end
      end
      cycle <= cycle + 1;
    end
  end

  // MONITOR
  int  errors;
  int  blocks_checked;
  real worst;
  real sum_sq;
  int  points_total;

  typedef struct {
    bit      active;
    int      count;
    int      exp;
    xf_tag_t tag;
    bit      seen[NUM_SLOTS];
    int      re[NUM_SLOTS];
    int      im[NUM_SLOTS];
  } lane_state_t;

  lane_state_t lane_state[Ports][Lanes];

  int con_scaled = 0;

  task automatic finish_block(int port, int lane);
    int  r;
    real scale;
    real gain;
    real diff;
    real job_sq;
    int  points;
    if (queue[port][lane].size() == 0) begin
      // The TX FFTs run in every block, also after the stimulus has ended.
      if (port == 0 && cycle > num_blocks * block_cycles) return;
      $error("%s[%0d]: output block without an expected record", PortName[port], lane);
      errors++;
      return;
    end
    r = queue[port][lane].pop_front();
    points = rec_points[r];
    job_sq = 0.0;
    // The estimate keeps two more bits, and its error is measured in the LSB of the other
    // inverse outputs.
    scale = (port == PortEcho) ? 4.0 : 1.0;
    if (lane_state[port][lane].count != points) begin
      $error("%s[%0d]: %0d points, expected %0d", PortName[port], lane,
             lane_state[port][lane].count, points);
      errors++;
    end
    // The constraint turnaround scales the tail up, so the correction may leave with a lower
    // exponent. Its points are compared in the LSB of the expected exponent.
    gain = 1.0;
    if (port == PortCon && lane_state[port][lane].exp < rec_exp[r] &&
        lane_state[port][lane].exp >= rec_exp[r] - ConShiftMax) begin
      gain = 2.0 ** (lane_state[port][lane].exp - rec_exp[r]);
      con_scaled++;
    end else if (lane_state[port][lane].exp != rec_exp[r]) begin
      $error("%s[%0d] record %0d: exponent %0d, expected %0d", PortName[port], lane, r,
             lane_state[port][lane].exp, rec_exp[r]);
      errors++;
    end
    if (lane_state[port][lane].tag.epoch != TAG_EPOCH_W'(rec_epoch[r])
        || int'(lane_state[port][lane].tag.kind) != rec_kind[r]) begin
      $error("%s[%0d] record %0d: tag kind %0d epoch %0d, expected %0d %0d", PortName[port], lane,
             r, lane_state[port][lane].tag.kind, lane_state[port][lane].tag.epoch, rec_kind[r],
             rec_epoch[r]);
      errors++;
    end
    for (int i = 0; i < points; i++) begin
      if (!lane_state[port][lane].seen[i]) begin
        $error("%s[%0d] record %0d: point %0d missing", PortName[port], lane, r, i);
        errors++;
        continue;
      end
      diff = (lane_state[port][lane].re[i] * gain - rec_re[r][i]) / scale;
      diff = (diff < 0.0) ? -diff : diff;
      job_sq += diff * diff;
      if (diff > worst) worst = diff;
      if (diff > tol_max) begin
        $error("%s[%0d] record %0d point %0d re: got %0d expected %f", PortName[port], lane, r, i,
               lane_state[port][lane].re[i], rec_re[r][i]);
        errors++;
      end
      diff = (lane_state[port][lane].im[i] * gain - rec_im[r][i]) / scale;
      diff = (diff < 0.0) ? -diff : diff;
      job_sq += diff * diff;
      if (diff > worst) worst = diff;
      if (diff > tol_max) begin
        $error("%s[%0d] record %0d point %0d im: got %0d expected %f", PortName[port], lane, r, i,
               lane_state[port][lane].im[i], rec_im[r][i]);
        errors++;
      end
    end
    if ($sqrt(job_sq / (2 * points)) > tol_rms) begin
      $error("%s[%0d] record %0d: rms error %f", PortName[port], lane, r,
             $sqrt(job_sq / (2 * points)));
      errors++;
    end
    sum_sq += job_sq;
    points_total += 2 * points;
    blocks_checked++;
  endtask

  task automatic observe(int port, int lane, xf_stream_t s);
    if (!s.valid) return;
    if (s.first) begin
      if (lane_state[port][lane].active) begin
        $error("%s[%0d]: block restarted", PortName[port], lane);
        errors++;
      end
      lane_state[port][lane].active = 1'b1;
      lane_state[port][lane].count = 0;
      lane_state[port][lane].exp = s.exp;
      lane_state[port][lane].tag = s.tag;
      for (int i = 0; i < NUM_SLOTS; i++) lane_state[port][lane].seen[i] = 1'b0;
    end
    if (!lane_state[port][lane].active) begin
      $error("%s[%0d]: point without first", PortName[port], lane);
      errors++;
      return;
    end
    if (lane_state[port][lane].seen[s.idx]) begin
      $error("%s[%0d]: index %0d repeated", PortName[port], lane, s.idx);
      errors++;
    end
    if (s.exp != lane_state[port][lane].exp || s.tag != lane_state[port][lane].tag) begin
      $error("%s[%0d]: exponent or tag changed inside a block", PortName[port], lane);
      errors++;
    end
    lane_state[port][lane].seen[s.idx] = 1'b1;
    lane_state[port][lane].re[s.idx]   = s.data.re;
    lane_state[port][lane].im[s.idx]   = s.data.im;
    lane_state[port][lane].count++;
    if (s.last) begin
      finish_block(port, lane);
      lane_state[port][lane].active = 1'b0;
    end
  endtask

  // The capture port carries both capture paths, told apart by the tag of the path 13 jobs.
  function automatic int cap_lane(xf_stream_t s);
    for (int b = 0; b < num_blocks; b++) begin
      if (has_cap2[b] && s.tag.pair == PAIR_W'(p13_pair[b]) && s.tag.part == PART_W'(p13_part[b])
          && s.tag.epoch == TAG_EPOCH_W'(p13_epoch[b])) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        observe(0, p, tx_spec[p]);
        observe(1, p, echo_est[p]);
        observe(2, p, err_spec[p]);
      end
      observe(3, 0, con_out);
      observe(4, cap_lane(cap_out), cap_out);
      for (int s = 0; s < NUM_RES_STREAMS; s++) observe(5, s, res_out[s]);
    end
  end

  // WATCHDOG
  int cycles_run;
  always @(posedge clk) begin
    cycles_run++;
    if (cycles_run > WatchdogCycles) begin
      $error("watchdog: %0d blocks checked", blocks_checked);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // SEQUENCE
  initial begin
    string stim;
    string expect_file;
    string command;
    int rc;
    int left;
    rst_n <= 1'b0;  // an edge at time zero, so every asynchronous reset sees it
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rate_2g5 = $test$plusargs("RATE_2G5");
    block_cycles = rate_2g5 ? 2 * BLOCK_LEN : BLOCK_LEN;
    if (!$value$plusargs("TOL_MAX=%f", tol_max)) tol_max = 5.0;
    if (!$value$plusargs("TOL_RMS=%f", tol_rms)) tol_rms = 1.0;
    stim = $sformatf("build/xform/unit_stim_%0d.txt", seed);
    expect_file = $sformatf("build/xform/unit_expect_%0d.txt", seed);
    command = $sformatf(
        {
          "cd dv/unit/xform && python3 xform_unit_vectors.py --seed %0d",
          " --stim ../../../%s --expect ../../../%s"
        },
        seed,
        stim,
        expect_file
    );
    rc = $system(command);
    if (rc != 0) $fatal(1, "vector generator failed: %s", command);
    read_stimulus(stim);
    read_expected(expect_file);
    $display("%0d blocks of stimulus, %0d expected output blocks", num_blocks, num_records);

    errors = 0;
    worst = 0.0;
    sum_sq = 0.0;
    cycle = 0;
    timebase = '0;
    ctl = '0;
    snap_job = '0;
    tx = '0;
    tx_valid = 1'b0;
    err = '0;
    err_valid = 1'b0;
    err_first = 1'b0;
    err_epoch = '0;
    out_spec = '0;
    con_in = '0;
    cap_in = '0;
    cap_fft_in = '0;
    res_in = '0;
    repeat (4 + seed % 5) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= (num_blocks + 6) * block_cycles);
    left = 0;
    for (int p = 0; p < Ports; p++) begin
      for (int l = 0; l < Lanes; l++) begin
        if (queue[p][l].size() != 0) begin
          $error("%s[%0d]: %0d expected blocks never came", PortName[p], l, queue[p][l].size());
          left += queue[p][l].size();
        end
      end
    end
    if (left != 0) errors++;
    $display("checked %0d output blocks, worst error %f LSB, rms %f LSB", blocks_checked, worst,
             $sqrt(sum_sq / ((points_total > 0) ? points_total : 1)));
    $display("%0d constraint corrections scaled up in the turnaround", con_scaled);
    if (con_scaled == 0) begin
      $display("no constraint correction was scaled up");
      errors++;
    end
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

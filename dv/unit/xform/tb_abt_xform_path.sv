// Transform path bench: forward and inverse jobs checked against numpy.fft.
`timescale 1ns / 1ps

module tb_abt_xform_path #(
    parameter bit WIDE = 1'b0  // an output path: 18-bit input, 20-bit core
);
  import abt_pkg::*;
  import abt_xform_pkg::out_stream_t;
  import abt_xform_pkg::OUT_SPEC_W;
  import abt_xform_pkg::OUT_CORE_W;

  localparam int unsigned MaxJobs = 256;
  localparam int unsigned WatchdogCycles = 200_000;

  // PLUSARGS
  string vectors;
  string generator;
  real   tol_max;
  real   tol_rms;
  int    seed;
  bit    mid_reset;
  bit    mid_flush;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // DUT
  // The bench drives the 18-bit word, and a 16-bit path takes its low 16 bits.
  out_stream_t in_stream;
  logic        in_inverse;
  logic        in_flip;
  logic        flush;
  xf_stream_t  out_stream;

  if (WIDE) begin : g_wide
    abt_xform_path #(
        .in_t      (out_stream_t),
        .CORE_WIDTH(OUT_CORE_W)
    ) dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .flush_i  (flush),
        .in_i     (in_stream),
        .inverse_i(in_inverse),
        .flip_i   (in_flip),
        .fine_i   (1'b0),
        .out_o    (out_stream)
    );
  end else begin : g_stream
    xf_stream_t narrow;

    always_comb begin
      narrow.valid   = in_stream.valid;
      narrow.first   = in_stream.first;
      narrow.last    = in_stream.last;
      narrow.idx     = in_stream.idx;
      narrow.data.re = XF_W'(in_stream.data.re);
      narrow.data.im = XF_W'(in_stream.data.im);
      narrow.exp     = in_stream.exp;
      narrow.tag     = in_stream.tag;
    end

    abt_xform_path dut (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .flush_i  (flush),
        .in_i     (narrow),
        .inverse_i(in_inverse),
        .flip_i   (in_flip),
        .fine_i   (1'b0),
        .out_o    (out_stream)
    );
  end

  // JOBS
  typedef struct {
    string   name;
    int      gap;
    bit      inverse;
    bit      flip;
    int      exp_in;
    int      exp_out;
    xf_tag_t tag;
    int      in_re[NUM_SLOTS];
    int      in_im[NUM_SLOTS];
    real     exp_re[NUM_SLOTS];
    real     exp_im[NUM_SLOTS];
  } job_t;

  job_t job_list [MaxJobs];
  int   num_jobs;

  task automatic read_jobs(string path);
    int fd;
    int rc;
    int index;
    int kind;
    int pair;
    int part;
    int epoch;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    rc = $fscanf(fd, "%s %d", word, num_jobs);
    if (rc != 2 || num_jobs > MaxJobs) $fatal(1, "bad vector header in %s", path);
    for (int j = 0; j < num_jobs; j++) begin
      rc = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %s",
          word,
          job_list[j].gap,
          job_list[j].inverse,
          job_list[j].flip,
          job_list[j].exp_in,
          job_list[j].exp_out,
          kind,
          pair,
          part,
          epoch,
          job_list[j].name
      );
      if (rc != 11) $fatal(1, "bad job line %0d in %s", j, path);
      job_list[j].tag.kind  = xf_kind_e'(kind);
      job_list[j].tag.pair  = PAIR_W'(pair);
      job_list[j].tag.part  = PART_W'(part);
      job_list[j].tag.epoch = TAG_EPOCH_W'(epoch);
      for (int i = 0; i < NUM_SLOTS; i++) begin
        rc = $fscanf(fd, "%d %d", job_list[j].in_re[i], job_list[j].in_im[i]);
        if (rc != 2) $fatal(1, "bad input word in job %0d", j);
      end
      for (int i = 0; i < NUM_SLOTS; i++) begin
        rc = $fscanf(fd, "%d %f %f", index, job_list[j].exp_re[i], job_list[j].exp_im[i]);
        if (rc != 3 || index != i) $fatal(1, "bad expected word in job %0d", j);
      end
    end
    $fclose(fd);
  endtask

  // DRIVER
  int jobs_sent;
  int reset_after;  // job count at which the mid-traffic reset is applied

  task automatic idle_cycle();
    in_stream  <= '0;
    in_inverse <= 1'b0;
    in_flip    <= 1'b0;
    @(posedge clk);
  endtask

  task automatic send_job(int j);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      in_stream.valid   <= 1'b1;
      in_stream.first   <= (i == 0);
      in_stream.last    <= (i == NUM_SLOTS - 1);
      in_stream.idx     <= SLOT_W'(i);
      in_stream.data.re <= OUT_SPEC_W'(job_list[j].in_re[i]);
      in_stream.data.im <= OUT_SPEC_W'(job_list[j].in_im[i]);
      in_stream.exp     <= XF_EXP_W'(job_list[j].exp_in);
      in_stream.tag     <= job_list[j].tag;
      in_inverse        <= job_list[j].inverse;
      in_flip           <= job_list[j].flip;
      @(posedge clk);
    end
  endtask

  // MONITOR
  int expect_queue[$];
  int errors;
  int jobs_checked;
  real worst;
  real sum_sq;
  int points_checked;
  int got_re[NUM_SLOTS];
  int got_im[NUM_SLOTS];
  bit seen[NUM_SLOTS];
  int out_count;
  int current;
  int out_exp;
  xf_tag_t out_tag;

  task automatic check_job(int j);
    real job_sq;
    real diff;
    job_sq = 0.0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!seen[i]) begin
        $error("job %s: index %0d missing", job_list[j].name, i);
        errors++;
      end
      diff = (got_re[i] - job_list[j].exp_re[i]);
      diff = (diff < 0.0) ? -diff : diff;
      if (diff > worst) worst = diff;
      if (diff > tol_max) begin
        $error("job %s idx %0d re: got %0d expected %f", job_list[j].name, i, got_re[i],
               job_list[j].exp_re[i]);
        errors++;
      end
      job_sq += diff * diff;
      diff = (got_im[i] - job_list[j].exp_im[i]);
      diff = (diff < 0.0) ? -diff : diff;
      if (diff > worst) worst = diff;
      if (diff > tol_max) begin
        $error("job %s idx %0d im: got %0d expected %f", job_list[j].name, i, got_im[i],
               job_list[j].exp_im[i]);
        errors++;
      end
      job_sq += diff * diff;
    end
    if ($sqrt(job_sq / (2 * NUM_SLOTS)) > tol_rms) begin
      $error("job %s: rms error %f LSB over %f", job_list[j].name, $sqrt(job_sq / (2 * NUM_SLOTS)),
             tol_rms);
      errors++;
    end
    if (out_exp != job_list[j].exp_out) begin
      $error("job %s: exponent %0d expected %0d", job_list[j].name, out_exp, job_list[j].exp_out);
      errors++;
    end
    if (out_tag != job_list[j].tag) begin
      $error("job %s: tag not carried through", job_list[j].name);
      errors++;
    end
    sum_sq += job_sq;
    points_checked += 2 * NUM_SLOTS;
    jobs_checked++;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_stream.valid) begin
      if (out_stream.first) begin
        if (out_count != 0) begin
          $error("output block restarted after %0d points", out_count);
          errors++;
        end
        if (expect_queue.size() == 0) begin
          $error("output without a job");
          errors++;
          current = -1;
        end else begin
          current = expect_queue.pop_front();
        end
        out_count = 0;
        out_exp   = out_stream.exp;
        out_tag   = out_stream.tag;
        for (int i = 0; i < NUM_SLOTS; i++) seen[i] = 1'b0;
      end
      if (seen[out_stream.idx]) begin
        $error("index %0d repeated", out_stream.idx);
        errors++;
      end
      if (out_stream.exp != out_exp || out_stream.tag != out_tag) begin
        $error("exponent or tag changed inside a block");
        errors++;
      end
      seen[out_stream.idx]   = 1'b1;
      got_re[out_stream.idx] = out_stream.data.re;
      got_im[out_stream.idx] = out_stream.data.im;
      out_count++;
      if (out_stream.last != (out_count == NUM_SLOTS)) begin
        $error("last flag at point %0d", out_count);
        errors++;
      end
      if (out_count == NUM_SLOTS) begin
        if (current >= 0) check_job(current);
        out_count = 0;
      end
    end
  end

  // WATCHDOG
  int cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d jobs checked of %0d", jobs_checked, num_jobs);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // SEQUENCE
  initial begin
    int rc;
    int skipped;
    rst_n <= 1'b0;  // an edge at time zero, so every asynchronous reset sees it
    if (!$value$plusargs("VECTORS=%s", vectors)) vectors = "";
    if (!$value$plusargs("TOL_MAX=%f", tol_max)) tol_max = 5.0;
    if (!$value$plusargs("TOL_RMS=%f", tol_rms)) tol_rms = 1.0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    mid_reset = $test$plusargs("MID_RESET");
    mid_flush = $test$plusargs("MID_FLUSH");
    if (vectors == "") begin
      vectors = $sformatf("build/xform/path_vectors_%0d.txt", seed);
      generator =
          $sformatf("python3 dv/unit/xform/xform_vectors.py --seed %0d --out %s", seed, vectors);
      rc = $system(generator);
      if (rc != 0) $fatal(1, "vector generator failed: %s", generator);
    end
    read_jobs(vectors);
    $display("%0d jobs from %s, tolerance %f LSB max, %f LSB rms", num_jobs, vectors, tol_max,
             tol_rms);

    errors = 0;
    worst = 0.0;
    sum_sq = 0.0;
    skipped = 0;
    in_stream = '0;
    in_inverse = 1'b0;
    in_flip = 1'b0;
    flush = 1'b0;
    repeat (5 + seed % 7) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    reset_after = (mid_reset || mid_flush) ? num_jobs / 3 : -1;
    for (int j = 0; j < num_jobs; j++) begin
      for (int g = 0; g < job_list[j].gap * NUM_SLOTS; g++) idle_cycle();
      if (j == reset_after) begin
        // Jobs still in flight are lost with the reset, and the next job starts right after it.
        repeat (NUM_SLOTS / 2 + seed % 17) idle_cycle();
        if (mid_flush) begin
          flush <= 1'b1;
          @(posedge clk);
          flush <= 1'b0;
          @(posedge clk);
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
        end
        skipped = expect_queue.size() + ((out_count != 0) ? 1 : 0);
        expect_queue.delete();
        out_count = 0;
        rst_n <= 1'b1;
      end
      expect_queue.push_back(j);
      send_job(j);
    end
    repeat (4 * NUM_SLOTS) idle_cycle();

    if (expect_queue.size() != 0) begin
      $error("%0d jobs produced no output", expect_queue.size());
      errors++;
    end
    if (jobs_checked + skipped != num_jobs) begin
      $error("%0d jobs checked, %0d lost to reset, %0d sent", jobs_checked, skipped, num_jobs);
      errors++;
    end
    $display("checked %0d jobs, worst error %f LSB, rms %f LSB", jobs_checked, worst,
             $sqrt(sum_sq / ((points_checked > 0) ? points_checked : 1)));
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

// Testbench of the receive equalizer and deskew on synthetic ISI channels.
module tb_abt_rxeq;

  import abt_pkg::*;

  localparam int MaxSymbols = 262144;
  localparam int MainTap = abt_rxeq_pkg::FFE_MAIN;  // FFE tap set to 1.0 by initialization
  localparam int RefWords = 26;
  // One pair's MSE over 2048 symbols scatters by about 0.5 dB between two runs
  // of the same algorithm, so a pair is held to 1.5 dB and the mean of the
  // four pairs to 0.5 dB.
  localparam real PairToleranceDb = 1.5;
  localparam real MeanToleranceDb = 0.5;
  localparam int SkewMargin = 16;  // input symbols of the widest skew
  localparam int SearchLow = -80;  // outputs are counted from the end of priming, so offsets can be negative
  localparam int SearchHigh = 80;
  localparam int FlushSymbols = 300;
  localparam int MeasureLen = 256;
  localparam int AlignAt = 1400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time zero, so every asynchronous reset sees an edge
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE DATA
  logic [NUM_PAIRS*EQ_IN_W-1:0] in_mem[MaxSymbols];
  logic [15:0] code_mem[MaxSymbols];
  logic [31:0] ref_mem[RefWords];
  int n_symbols;
  int n_train;
  int mse_window;
  int data_end;
  int errors = 0;
  bit rate_2g5;
  string channel;  // committed cable plant, or empty for the synthetic channels
  string plant_args = "";  // extra options of the plant vectors
  int plant_symbols;
  int plant_gear2;
  bit plant;
  int measure_start = 1000;
  int check_from;

  function automatic int ref_word(int index);
    return int'(ref_mem[index]);
  endfunction

  // TIME BASE
  timebase_t timebase;
  ctl_t ctl;
  cfg_t cfg;
  int block_cycles;

  // Known from time zero, because the clock gates check their enables in reset too
  initial timebase = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
    end else begin
      timebase.cycle     <= (int'(timebase.cycle) == block_cycles - 1) ? '0 : timebase.cycle + 1'b1;
      timebase.blk_start <= (int'(timebase.cycle) == block_cycles - 1);
      timebase.sym_en    <= rate_2g5 ? (int'(timebase.cycle) % 2 == 1) : 1'b1;
      timebase.rate      <= rate_2g5 ? RATE_2G5 : RATE_5G;
      if (int'(timebase.cycle) == block_cycles - 1) timebase.epoch <= timebase.epoch + 1'b1;
    end
  end

  // STIMULUS
  int unsigned in_index = 0;
  logic [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq_sample;
  logic eq_valid;

  assign eq_valid  = timebase.sym_en;
  assign eq_sample = (in_index < n_symbols) ? in_mem[in_index] : '0;

  always @(posedge clk) begin
    if (rst_n && eq_valid) in_index <= in_index + 1;
  end

  // DESIGN
  logic [NUM_PAIRS-1:0][SOFT_W-1:0] eq_soft;
  logic [NUM_PAIRS-1:0][PAM_W-1:0] eq_code;
  logic eq_sym_valid;
  logic [NUM_PAIRS-1:0][ERR_W-1:0] slicer_err;
  logic slicer_err_valid;
  logic signed [SOFT_W+2:0] ted_sample;
  logic signed [PAM_W+1:0] ted_decision;
  logic ted_valid;
  logic [NUM_PAIRS-1:0] modulo_active;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps;
  logic ffe_load = 1'b0;
  logic start_done;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps = '0;
  logic [NUM_PAIRS-1:0][SOFT_W-1:0] rx_soft;
  logic [NUM_PAIRS-1:0][PAM_W-1:0] rx_code;
  logic rx_strobe;
  logic rx_valid;
  logic rx_precode;

  abt_rxeq u_rxeq (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .timebase_i        (timebase),
      .ctl_i             (ctl),
      .cfg_i             (cfg),
      .eq_i              (eq_sample),
      .eq_valid_i        (eq_valid),
      .rx_precode_i      (rx_precode),
      .rx_strobe_i       (rx_strobe),
      .soft_o            (eq_soft),
      .code_o            (eq_code),
      .sym_valid_o       (eq_sym_valid),
      .slicer_err_o      (slicer_err),
      .slicer_err_valid_o(slicer_err_valid),
      .ted_sample_o      (ted_sample),
      .ted_decision_o    (ted_decision),
      .ted_valid_o       (ted_valid),
      .modulo_active_o   (modulo_active),
      .mse_o             (mse),
      .mse_lt_o          (mse_lt),
      .mse_block_o       (),
      .dfe_taps_o        (dfe_taps),
      .ffe_taps_o        (ffe_taps),
      .ffe_load_i        (ffe_load),
      .ffe_load_taps_i   (ffe_load_taps),
      .start_done_o      (start_done)
  );

  abt_deskew u_deskew (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .timebase_i  (timebase),
      .ctl_i       (ctl),
      .cfg_i       (cfg),
      .soft_i      (eq_soft),
      .code_i      (eq_code),
      .valid_i     (eq_sym_valid),
      .soft_o      (rx_soft),
      .code_o      (rx_code),
      .strobe_o    (rx_strobe),
      .data_valid_o(rx_valid)
  );

  // MONITORS
  // Every equalizer output and every strobe is recorded by its running index.
  // A strobe records which alignment it should show: the raw one of each pair
  // before the new delays reach the deskew unit, the common one after.
  int unsigned out_count = 0;
  int unsigned strobe_count = 0;
  logic [MSE_W-1:0] mse_hist[NUM_PAIRS][MaxSymbols];
  logic [MSE_W-1:0] mse_lt_hist[NUM_PAIRS][MaxSymbols];
  logic [PAM_W-1:0] code_hist[NUM_PAIRS][MaxSymbols];
  logic signed [SOFT_W-1:0] soft_hist[NUM_PAIRS][MaxSymbols];
  logic valid_hist[MaxSymbols];
  bit aligned_hist[MaxSymbols];
  bit delay_pending = 1'b0;
  bit delay_applied = 1'b0;
  int unsigned boundary_cycle;
  bit in_data = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (eq_sym_valid) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          mse_hist[p][out_count]    <= mse[p];
          mse_lt_hist[p][out_count] <= mse_lt[p];
        end
        out_count <= out_count + 1;
      end
      if (timebase.blk_start && delay_pending) begin
        delay_pending  <= 1'b0;
        delay_applied  <= 1'b1;
        boundary_cycle <= cycle;
      end
      if (rx_strobe) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          code_hist[p][strobe_count] <= rx_code[p];
          soft_hist[p][strobe_count] <= rx_soft[p];
        end
        valid_hist[strobe_count] <= rx_valid;
        aligned_hist[strobe_count] <= delay_applied && (cycle >= boundary_cycle + 2);
        strobe_count <= strobe_count + 1;
      end
      if (rx_valid && !in_data) begin
        $error("data_valid_o high outside DATA at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // LOCK DETECTOR
  // Every pair of these runs follows its partner, so the detector must neither restart nor turn
  // one. The last window mean of each pair is printed at the end.
  real lock_corr_last[NUM_PAIRS] = '{default: -99.0};

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_lock_check
    always @(posedge clk) begin
      if (u_rxeq.lock_corr_valid[p]) lock_corr_last[p] = real'(u_rxeq.lock_corr[p]) / 16.0;
      if (u_rxeq.restart[p] || u_rxeq.invert[p]) begin
        $error("pair %0d restarted or turned at cycle %0d, window mean %0.2f levels", p, cycle,
               real'(u_rxeq.lock_corr[p]) / 16.0);
        errors++;
      end
    end
  end

  // PRECODE ANNOUNCEMENT
  int precode_strobe = -1;

  assign rx_precode = rx_strobe && (int'(strobe_count) == precode_strobe);

  // WATCHDOG
  int unsigned cycle_limit;

  always @(posedge clk) begin
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // HELPERS
  task automatic at_strobe(int unsigned k);
    wait (strobe_count >= k);
    @(negedge clk);
  endtask

  function automatic logic [PAM_W-1:0] expected_code(int p, int n);
    return code_mem[n][PAM_W*p+:PAM_W];
  endfunction

  function automatic real tap_value(logic [FFE_COEF_W-1:0] tap);
    return real'($signed(tap)) / real'(1 << FFE_COEF_FRAC);
  endfunction

  function automatic real to_db(real ratio);
    return 10.0 * $ln(ratio) / $ln(10.0);
  endfunction

  int raw_offset[NUM_PAIRS];
  int common_offset;

  // Find the symbol offset of each pair from its decisions, as a PCS would
  // from its framing. The decisions are compared with every candidate offset.
  task automatic measure_offsets();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int found = SearchLow - 1;
      for (int r = SearchLow; r < SearchHigh; r++) begin
        int miss = 0;
        for (int k = measure_start; k < measure_start + MeasureLen; k++) begin
          if (code_hist[p][k] !== expected_code(p, k - r)) miss++;
        end
        if (miss == 0) begin
          if (found >= SearchLow) begin
            $error("pair %0d matches at offsets %0d and %0d", p, found, r);
            errors++;
          end
          found = r;
        end
      end
      if (found < SearchLow) begin
        $error("pair %0d: decisions match the training sequence at no offset", p);
        errors++;
        found = 0;
      end
      raw_offset[p] = found;
    end
    common_offset = raw_offset[0];
    for (int p = 1; p < NUM_PAIRS; p++) begin
      if (raw_offset[p] > common_offset) common_offset = raw_offset[p];
    end
    for (int p = 1; p < NUM_PAIRS; p++) begin
      if (raw_offset[p] - raw_offset[0] != ref_word(18 + p) - ref_word(18)) begin
        $error("pair %0d offset %0d does not follow its arrival skew (pair 0 at %0d)", p,
               raw_offset[p], raw_offset[0]);
        errors++;
      end
    end
    $display("offsets %0d %0d %0d %0d, common %0d", raw_offset[0], raw_offset[1], raw_offset[2],
             raw_offset[3], common_offset);
  endtask

  // MAIN SEQUENCE
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] saved_taps;
  logic [MSE_W-1:0] saved_mse_lt;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] exported_taps;
  int first_data;

  string vec_dir;
  int vec_seed;

  initial begin
    int rc;
    rst_n = 1'b0;

    rate_2g5 = $test$plusargs("rate2g5");
    block_cycles = rate_2g5 ? 2 * BLOCK_LEN : BLOCK_LEN;
    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = "build/rxeq/vec";
    plant = $value$plusargs("channel=%s", channel);
    if ($value$plusargs("symbols=%d", plant_symbols))
      plant_args = $sformatf(" --symbols %0d", plant_symbols);
    if ($value$plusargs("gear2=%d", plant_gear2))
      plant_args = {plant_args, $sformatf(" --gear2 %0d", plant_gear2)};
    vec_seed = int'(abt_rand_pkg::test_seed());
    $display("vector seed %0d", vec_seed);
    rc = $system(
        $sformatf(
            "python3 dv/unit/rxeq/gen_rxeq_vectors.py %s --seed %0d%s",
            vec_dir,
            vec_seed,
            plant ? $sformatf(
                " --channel %s --rate %s%s", channel, rate_2g5 ? "2g5" : "5g", plant_args
            ) : ""
        )
    );
    if (rc != 0) begin
      $display("vector generation failed with %0d", rc);
      $display("TEST FAILED");
      $fatal(1);
    end
    $readmemh({vec_dir, "/rxeq_in.hex"}, in_mem);
    $readmemh({vec_dir, "/rxeq_codes.hex"}, code_mem);
    $readmemh({vec_dir, "/rxeq_ref.hex"}, ref_mem);
    n_symbols   = ref_word(0);
    n_train     = ref_word(1);
    mse_window  = ref_word(2);
    data_end    = ref_word(3);
    check_from  = ref_word(23);
    cycle_limit = (n_symbols + 4 * FlushSymbols) * (rate_2g5 ? 2 : 1) + 2000;
    $display("rate %s, %0d symbols, vector seed %0d, %s", rate_2g5 ? "2.5G" : "5G", n_symbols,
             vec_seed, plant ? channel : "synthetic channels");

    ctl = '0;
    cfg = '0;
    // The reference trains by LMS alone, while the start would load pinned pair A in EQ.
    cfg.lms_only = 1'b1;
    ctl.state    = ST_IDLE;
    ctl.tim_mode = TIM_OFF;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // Taps after initialization
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < FFE_TAPS; k++) begin
        if (ffe_taps[p][k] !== ((k == MainTap) ? FFE_COEF_W'(1 << FFE_COEF_FRAC) : '0)) begin
          $error("pair %0d FFE tap %0d is %h after init", p, k, ffe_taps[p][k]);
          errors++;
        end
      end
    end

    if (plant) begin
      train_blind();
    end else begin
      train_and_precode();
    end

    $display("last lock window mean of y a, levels: %0.2f %0.2f %0.2f %0.2f (-99 without a window)",
             lock_corr_last[0], lock_corr_last[1], lock_corr_last[2], lock_corr_last[3]);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

  // BLIND TRAINING ON A CABLE PLANT
  // The control word of TIMING enables the FFE alone, and the equalizer must
  // adapt its DFE there as well, as the reference does. The timing loop is
  // marked as running, so pair A keeps its main tap. Decisions are checked
  // from the symbol after which the reference makes no more errors.
  task automatic train_blind();
    ctl.state     = ST_TIMING;
    ctl.tim_mode  = TIM_TRACK;
    ctl.ffe_adapt = 1'b1;
    ctl.mu_ffe    = 5'(ref_word(4));
    ctl.mu_dfe    = 5'(ref_word(5));
    wait (in_index >= ref_word(22));
    @(negedge clk);
    ctl.state     = ST_EQ;
    ctl.dfe_adapt = 1'b1;
    if (ref_word(24) != 0) begin
      wait (in_index >= ref_word(24));
      @(negedge clk);
      ctl.mu_ffe = 5'(ref_word(25));
      ctl.mu_dfe = 5'(ref_word(25));
    end

    measure_start = check_from + 200;
    at_strobe(measure_start + MeasureLen);
    measure_offsets();
    at_strobe(n_symbols + common_offset - 10);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("pair %0d: FFE taps %0d..%0d %.3f %.3f %.3f %.3f %.3f, DFE taps 1..3 %.3f %.3f %.3f",
               p, MainTap - 2, MainTap + 2, tap_value(ffe_taps[p][MainTap-2]), tap_value(
               ffe_taps[p][MainTap-1]), tap_value(ffe_taps[p][MainTap]), tap_value(
               ffe_taps[p][MainTap+1]), tap_value(ffe_taps[p][MainTap+2]), real'($signed
               (dfe_taps[p][0])) / 1024.0, real'($signed(dfe_taps[p][1])) / 1024.0, real'($signed
               (dfe_taps[p][2])) / 1024.0);
    end
    check_codes();
    check_mse();
    if (ffe_taps[0][MainTap] !== FFE_COEF_W'(1 << FFE_COEF_FRAC)) begin
      $error("pair 0 main tap moved while the timing loop runs");
      errors++;
    end
  endtask

  // TRAINING, PRECODE SWITCH AND DATA ON THE SYNTHETIC CHANNELS
  task automatic train_and_precode();
    ctl.state     = ST_EQ;
    ctl.ffe_adapt = 1'b1;
    ctl.dfe_adapt = 1'b1;
    ctl.mu_ffe    = 5'(ref_word(4));
    ctl.mu_dfe    = 5'(ref_word(5));

    at_strobe(measure_start + MeasureLen);
    measure_offsets();
    first_data = n_train + common_offset;

    // New delays, taken at the next block boundary
    at_strobe(AlignAt);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cfg.deskew_delay[p] = 5'(common_offset - raw_offset[p]);
    end
    delay_pending = 1'b1;

    at_strobe(first_data - 700);
    ctl.state = ST_EXCHANGE;
    precode_strobe = first_data - PRECODE_LEAD;

    at_strobe(first_data - 300);
    ctl.dfe_export = 1'b1;
    @(negedge clk);
    ctl.dfe_export = 1'b0;
    exported_taps  = dfe_taps;
    precode_with_export();

    // Data
    at_strobe(first_data + 20);
    ctl.state = ST_DATA;
    in_data   = 1'b1;
    if (modulo_active !== 4'hf) begin
      $error("modulo not active in every pair after the first data symbol: %b", modulo_active);
      errors++;
    end
    repeat (6) @(negedge clk);
    if (rx_valid !== 1'b1) begin
      $error("data_valid_o low in DATA with the buffers full");
      errors++;
    end

    // Freeze of pair B
    at_strobe(first_data + 200);
    ctl.freeze[1] = 1'b1;
    repeat (4) @(negedge clk);
    saved_taps   = ffe_taps;
    saved_mse_lt = mse_lt[1];
    at_strobe(first_data + 600);
    if (ffe_taps[1] !== saved_taps[1] || mse_lt[1] !== saved_mse_lt) begin
      $error("pair 1 taps or long-term MSE moved while frozen");
      errors++;
    end
    if (ffe_taps[0] === saved_taps[0]) begin
      $error("pair 0 taps did not move while pair 1 was frozen");
      errors++;
    end
    ctl.freeze[1] = 1'b0;

    // Snapshot load
    at_strobe(first_data + 700);
    saved_taps = ffe_taps;
    at_strobe(first_data + 800);
    ffe_load_taps = saved_taps;
    ffe_load = 1'b1;
    @(negedge clk);
    ffe_load = 1'b0;
    if (ffe_taps !== saved_taps) begin
      $error("FFE taps differ from the loaded set");
      errors++;
    end

    at_strobe(n_symbols + common_offset - 10);
    check_codes();
    check_mse();
    if (dfe_taps !== exported_taps) begin
      $error("DFE taps moved after the export");
      errors++;
    end
  endtask

  // CHECKS
  // The partner precodes with the taps that were exported. The script checks
  // them against the channel as equalized by the exported FFE taps, and
  // rewrites the data part of the input, which has not been sent yet.
  task automatic precode_with_export();
    string taps_file = {vec_dir, "/rxeq_taps.hex"};
    int fd = $fopen(taps_file, "w");
    int rc;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < DFE_TAPS; k++) $fdisplay(fd, "%h", dfe_taps[p][k]);
      for (int k = 0; k < FFE_TAPS; k++) $fdisplay(fd, "%h", ffe_taps[p][k]);
    end
    $fclose(fd);
    if (in_index + SkewMargin > n_train) begin
      $error("input already at %0d when the data part is rewritten", in_index);
      errors++;
    end
    rc = $system(
        $sformatf(
            "python3 dv/unit/rxeq/gen_rxeq_vectors.py %s --seed %0d --precode-taps %s",
            vec_dir,
            vec_seed,
            taps_file
        )
    );
    if (rc != 0) begin
      $error("exported taps failed the channel check (%0d)", rc);
      errors++;
    end
    $readmemh({vec_dir, "/rxeq_in.hex"}, in_mem);
  endtask

  task automatic check_codes();
    int compared = 0;
    int wrong = 0;
    int data_compared = 0;
    for (int k = plant ? 0 : measure_start; k < int'(strobe_count); k++) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        int n = k - (aligned_hist[k] ? common_offset : raw_offset[p]);
        if (n < check_from || n >= data_end) continue;
        compared++;
        if (n >= n_train) data_compared++;
        if (code_hist[p][k] !== expected_code(p, n)) begin
          if (wrong < 10) begin
            $error("strobe %0d pair %0d symbol %0d: code %0d, expected %0d", k, p, n,
                   code_hist[p][k], expected_code(p, n));
          end
          wrong++;
        end
      end
    end
    $display("codes: %0d compared (%0d data), %0d wrong", compared, data_compared, wrong);
    if (wrong != 0) errors++;
    if (plant) begin
      if (compared < NUM_PAIRS * (data_end - check_from - 100)) begin
        $error("too few training symbols compared");
        errors++;
      end
      return;
    end
    if (data_compared < NUM_PAIRS * (data_end - n_train - 100)) begin
      $error("too few data symbols compared");
      errors++;
    end
    for (int k = AlignAt + 2 * BLOCK_LEN; k < int'(strobe_count); k++) begin
      if (!aligned_hist[k]) begin
        $error("new delays not applied by strobe %0d", k);
        errors++;
        break;
      end
    end
  endtask

  function automatic bit outside(real value, real limit);
    return value > limit || value < -limit;
  endfunction

  task automatic check_mse();
    real train_mean = 0.0;
    real data_mean = 0.0;
    real lt_mean = 0.0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real train_sum = 0.0;
      real data_sum = 0.0;
      real train_db;
      real data_db;
      real lt_db;
      int  train_end = plant ? data_end : n_train;
      for (int n = train_end - mse_window; n < train_end; n++) begin
        train_sum += real'(mse_hist[p][n+raw_offset[p]]);
      end
      for (int n = data_end - mse_window; n < data_end; n++) begin
        data_sum += real'(mse_hist[p][n+raw_offset[p]]);
      end
      train_db = to_db(train_sum / mse_window / real'(ref_word(6 + p)));
      data_db  = plant ? 0.0 : to_db(data_sum / mse_window / real'(ref_word(10 + p)));
      lt_db    = to_db(real'(mse_lt_hist[p][train_end-1+raw_offset[p]]) / real'(ref_word(14 + p)));
      if (plant) begin
        $display("pair %0d MSE against the reference: training %.2f dB, long-term %.2f dB", p,
                 train_db, lt_db);
      end else begin
        $display(
            "pair %0d MSE against the reference: training %.2f dB, data %.2f dB, long-term %.2f dB",
            p, train_db, data_db, lt_db);
      end
      if (outside(
              train_db, PairToleranceDb
          ) || outside(
              data_db, PairToleranceDb
          ) || outside(
              lt_db, PairToleranceDb
          )) begin
        $error("pair %0d MSE outside %.1f dB of the reference", p, PairToleranceDb);
        errors++;
      end
      train_mean += train_db / NUM_PAIRS;
      data_mean += data_db / NUM_PAIRS;
      lt_mean += lt_db / NUM_PAIRS;
    end
    if (plant) begin
      $display("mean MSE against the reference: training %.2f dB, long-term %.2f dB", train_mean,
               lt_mean);
    end else begin
      $display("mean MSE against the reference: training %.2f dB, data %.2f dB, long-term %.2f dB",
               train_mean, data_mean, lt_mean);
    end
    if (outside(
            train_mean, MeanToleranceDb
        ) || outside(
            data_mean, MeanToleranceDb
        ) || outside(
            lt_mean, MeanToleranceDb
        )) begin
      $error("mean MSE outside %.1f dB of the reference", MeanToleranceDb);
      errors++;
    end
  endtask

endmodule

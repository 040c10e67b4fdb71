// Testbench of the equalizer's restart of a pair that reproduces its own decisions or stays untrained, and of its turn of an inverted pair, seen at the ports.
module tb_abt_rxeq_restart;

  import abt_pkg::*;

  localparam int MaxSymbols = 320000;
  localparam int MainTap = abt_rxeq_pkg::FFE_MAIN;
  localparam int RefWords = 19;
  localparam int DoneTolerance = 64;  // advances between the model's and the block's done
  localparam int RestartTolerance = 32;  // advances between the model's and the block's restart
  localparam int FfeStepLimit = 8;  // s1.14 LSB that a tracking pair may move in two cycles
  localparam int DfeStepLimit = 2;  // s3.10 LSB
  localparam int CheckFrom = 4000;  // first output whose decision is checked
  localparam int OffsetLow = -64;
  localparam int OffsetHigh = 64;
  localparam int OffsetLen = 256;
  localparam int CutMargin = 200;  // outputs before the cut that are still checked
  localparam int RetrainLen = 1024;  // outputs after the input returns that are not checked

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE DATA
  logic [63:0] in_mem[MaxSymbols];
  logic [15:0] code_mem[MaxSymbols];
  logic [31:0] ref_mem[RefWords];
  int errors = 0;
  int n_symbols;
  int eq_entry;  // input symbol of the entry to EQ
  int cut_at;  // input symbols of the cut and the return of the pair's input
  int back_at;
  int model_done;  // advances of EQ to the model's last load, before and after the restart
  int model_restart;
  int model_restart_again;  // the second restart of an untrained pair, or -1
  int model_done_again;
  int pair;  // the pair whose input is cut, or whose FFE is loaded negated
  int loads_owed;
  bit turn_mode;
  bit untrained_mode;  // the pair sees noise alone, and its input is cut in one window
  int thaw_at;  // input symbol at which the untrained pair's freeze ends

  function automatic int ref_word(int index);
    return int'(ref_mem[index]);
  endfunction

  // TIME BASE
  timebase_t timebase;
  ctl_t ctl;
  cfg_t cfg;

  initial timebase = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '0;
    end else begin
      timebase.cycle     <= (int'(timebase.cycle) == BLOCK_LEN - 1) ? '0 : timebase.cycle + 1'b1;
      timebase.blk_start <= (int'(timebase.cycle) == BLOCK_LEN - 1);
      timebase.sym_en    <= 1'b1;
      timebase.rate      <= RATE_5G;
      if (int'(timebase.cycle) == BLOCK_LEN - 1) timebase.epoch <= timebase.epoch + 1'b1;
    end
  end

  // STIMULUS
  int unsigned in_index = 0;
  logic [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq_sample;
  logic eq_valid;

  // The stimulus stays within s4.11, so the file keeps 16 bits a pair and each is sign-extended
  // to the equalizer input.
  assign eq_valid = timebase.sym_en;
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      eq_sample[p] = (in_index < n_symbols) ? EQ_IN_W'($signed(in_mem[in_index][16*p+:16])) : '0;
    end
  end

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
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps = '0;
  logic start_done;

  abt_rxeq u_rxeq (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .timebase_i        (timebase),
      .ctl_i             (ctl),
      .cfg_i             (cfg),
      .eq_i              (eq_sample),
      .eq_valid_i        (eq_valid),
      .rx_precode_i      (1'b0),
      .rx_strobe_i       (1'b0),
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
      .dfe_taps_o        (dfe_taps),
      .ffe_taps_o        (ffe_taps),
      .ffe_load_i        (ffe_load),
      .ffe_load_taps_i   (ffe_load_taps),
      .start_done_o      (start_done)
  );

  // TAP HELPERS
  // Taps of the last two cycles
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_q;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_qq;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_q;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_qq;

  function automatic logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] unit_impulse();
    logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps = '0;
    taps[MainTap] = FFE_COEF_W'(1 << FFE_COEF_FRAC);
    return taps;
  endfunction

  // A restarted pair shows the unit impulse and a zero DFE at once.
  function automatic bit restarted_taps(int p);
    return ffe_taps[p] == unit_impulse() && dfe_taps[p] == '0;
  endfunction

  // A turned pair's main tap goes from negative to positive from one cycle to the next.
  function automatic bit turned_taps(int p);
    return $signed(ffe_q[p][MainTap]) < 0 && $signed(ffe_taps[p][MainTap]) > 0;
  endfunction

  function automatic int negated(logic [FFE_COEF_W-1:0] tap);
    int value = -int'($signed(tap));
    return (value > (1 << (FFE_COEF_W - 1)) - 1) ? (1 << (FFE_COEF_W - 1)) - 1 : value;
  endfunction

  // Largest distance of a pair's taps from the negation of the last cycle's, in s1.14 LSB
  function automatic int turn_distance(int p);
    int largest = 0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      int distance = int'($signed(ffe_taps[p][k])) - negated(ffe_q[p][k]);
      if (distance < 0) distance = -distance;
      if (distance > largest) largest = distance;
    end
    return largest;
  endfunction

  // MONITORS
  // Every advance of EQ is counted from the entry. A pair whose taps become the unit impulse
  // and a zero DFE in EQ is logged as a restart, with the history of start_done_o around it.
  bit in_eq = 1'b0;
  int eq_advances = 0;
  int unsigned out_count = 0;
  logic [PAM_W-1:0] code_hist[NUM_PAIRS][MaxSymbols];
  bit [NUM_PAIRS-1:0] restarted_q = '0;
  int restart_count[NUM_PAIRS] = '{default: 0};
  int restart_cycle[NUM_PAIRS];
  int restart_advance[NUM_PAIRS];
  int restart_again_advance = -1;  // second restart of the selected pair
  logic [7:0] done_hist = '0;  // start_done_o of the last eight cycles, newest in bit 0
  logic [7:0] done_at_restart;
  int done_rises = 0;
  int done_falls = 0;
  int done_rise_advance[2] = '{-1, -1};
  int done_fall_advance = -1;
  int ffe_step_at_restart[NUM_PAIRS];
  int dfe_step_at_restart[NUM_PAIRS];
  int internal_restart_cycle = -1;
  int turn_count[NUM_PAIRS] = '{default: 0};
  int turn_advance;
  int turn_distance_seen;
  int turn_dfe_step;
  logic [7:0] done_at_turn;

  function automatic int largest_ffe_step(int p);
    int largest = 0;
    for (int k = 0; k < FFE_TAPS; k++) begin
      int step = int'($signed(ffe_taps[p][k])) - int'($signed(ffe_qq[p][k]));
      if (step < 0) step = -step;
      if (step > largest) largest = step;
    end
    return largest;
  endfunction

  function automatic int largest_dfe_step(int p);
    int largest = 0;
    for (int k = 0; k < DFE_TAPS; k++) begin
      int step = int'($signed(dfe_taps[p][k])) - int'($signed(dfe_qq[p][k]));
      if (step < 0) step = -step;
      if (step > largest) largest = step;
    end
    return largest;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (eq_sym_valid) begin
        for (int p = 0; p < NUM_PAIRS; p++) code_hist[p][out_count] <= eq_code[p];
        out_count <= out_count + 1;
      end
      if (in_eq) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (turned_taps(p)) begin
            turn_count[p]++;
            if (turn_count[p] == 1) begin
              turn_advance       = eq_advances;
              turn_distance_seen = turn_distance(p);
              turn_dfe_step      = largest_dfe_step(p);
              done_at_turn       = {done_hist[6:0], start_done};
            end
            $display("pair %0d turned at cycle %0d, EQ advance %0d, start done %b (newest last)", p,
                     cycle, eq_advances, {done_hist[6:0], start_done});
          end
          if (restarted_taps(p) && !restarted_q[p]) begin
            restart_count[p]++;
            if (restart_count[p] == 1) begin
              restart_cycle[p]   = cycle;
              restart_advance[p] = eq_advances;
              done_at_restart    = {done_hist[6:0], start_done};
              for (int q = 0; q < NUM_PAIRS; q++) begin
                ffe_step_at_restart[q] = largest_ffe_step(q);
                dfe_step_at_restart[q] = largest_dfe_step(q);
              end
            end
            if (restart_count[p] == 2 && p == pair) restart_again_advance = eq_advances;
            $display("pair %0d restarted at cycle %0d, EQ advance %0d, start done %b (newest last)",
                     p, cycle, eq_advances, {done_hist[6:0], start_done});
          end
        end
        if (start_done && !done_hist[0]) begin
          if (done_rises < 2) done_rise_advance[done_rises] = eq_advances;
          done_rises++;
          $display("start done rose at cycle %0d, EQ advance %0d", cycle, eq_advances);
        end
        if (!start_done && done_hist[0]) begin
          done_fall_advance = eq_advances;
          done_falls++;
          $display("start done fell at cycle %0d, EQ advance %0d", cycle, eq_advances);
        end
        if (eq_valid) eq_advances <= eq_advances + 1;
        // for the log only: the design's own restart strobe, against the cycle seen at the ports
        if ((u_rxeq.restart[pair] || u_rxeq.invert[pair]) && internal_restart_cycle < 0)
          internal_restart_cycle = cycle;
      end
      for (int p = 0; p < NUM_PAIRS; p++) restarted_q[p] <= restarted_taps(p);
      done_hist <= {done_hist[6:0], start_done};
      ffe_q <= ffe_taps;
      ffe_qq <= ffe_q;
      dfe_q <= dfe_taps;
      dfe_qq <= dfe_q;
    end
  end

  // WINDOW LOG
  // The selected pair's window means and MSE at the window ends, for the log only
  always @(negedge clk) begin
    if (rst_n && in_eq && u_rxeq.lock_corr_valid[pair]) begin
      $display("pair %0d window end at EQ advance %0d: mean of y a %0.4f levels, MSE %04h", pair,
               eq_advances, real'($signed(u_rxeq.lock_corr[pair])) / 16.0, mse[pair]);
    end
  end

  // WATCHDOG
  int unsigned cycle_limit = 0;

  always @(posedge clk) begin
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // CHECKS
  task automatic check(bit ok, string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  function automatic logic [PAM_W-1:0] sent_code(int p, int n);
    return (n < 0) ? 'x : code_mem[n][PAM_W*p+:PAM_W];
  endfunction

  // A pair that decides the partner's symbols inverted shows the code of the opposite level.
  function automatic logic [PAM_W-1:0] decided_code(int p, int n, bit inverted);
    return inverted ? PAM_W'(15) - sent_code(p, n) : sent_code(p, n);
  endfunction

  // The offset of each pair is found from its decisions, as a PCS would from its framing.
  int offset[NUM_PAIRS];

  task automatic find_offsets(bit [NUM_PAIRS-1:0] inverted);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int found = OffsetLow - 1;
      if (untrained_mode && p == pair) begin
        offset[p] = 0;
        continue;
      end
      for (int r = OffsetLow; r < OffsetHigh; r++) begin
        int miss = 0;
        for (int k = CheckFrom; k < CheckFrom + OffsetLen; k++) begin
          if (code_hist[p][k] !== decided_code(p, k - r, inverted[p])) miss++;
        end
        if (miss == 0) begin
          check(found < OffsetLow, $sformatf("pair %0d matches at offsets %0d and %0d", p, found, r));
          found = r;
        end
      end
      check(found >= OffsetLow, $sformatf("pair %0d: decisions follow the partner at no offset", p));
      offset[p] = (found >= OffsetLow) ? found : 0;
    end
    $display("decision offsets %0d %0d %0d %0d", offset[0], offset[1], offset[2], offset[3]);
  endtask

  task automatic check_decisions(int p, int first, int last, bit inverted = 1'b0);
    int wrong = 0;
    int first_wrong = -1;
    for (int k = first; k < last; k++) begin
      if (code_hist[p][k] !== decided_code(p, k - offset[p], inverted)) begin
        if (first_wrong < 0) first_wrong = k;
        wrong++;
      end
    end
    $display("pair %0d: %0d wrong decisions in outputs %0d..%0d%0s", p, wrong, first, last - 1,
             inverted ? ", inverted" : "");
    check(wrong == 0, $sformatf("pair %0d: %0d wrong decisions from output %0d", p, wrong,
                                first_wrong));
  endtask

  // MAIN SEQUENCE
  string vec_dir;
  string when;  // the restart follows the start's last load (done) or a solve is in flight (solve)
  int load_latency;

  initial begin
    int rc;
    int vec_seed;
    int last_out;
    int restart_cycle_expected;
    int diff;
    int last_rise;
    rst_n = 1'b0;

    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = "build/rxeq/restart";
    if (!$value$plusargs("when=%s", when)) when = "done";
    if (!$value$plusargs("pair=%d", pair)) pair = 2;
    vec_seed = int'(abt_rand_pkg::test_seed());
    rc = $system($sformatf(
             "python3 dv/unit/rxeq/gen_restart_vectors.py %s --seed %0d --when %s --pair %0d",
             vec_dir, vec_seed, when, pair));
    if (rc != 0) begin
      $display("vector generation failed with %0d", rc);
      $display("TEST FAILED");
      $fatal(1);
    end
    $readmemh({vec_dir, "/restart_in.hex"}, in_mem);
    $readmemh({vec_dir, "/restart_codes.hex"}, code_mem);
    $readmemh({vec_dir, "/restart_ref.hex"}, ref_mem);
    n_symbols        = ref_word(0);
    eq_entry         = ref_word(1);
    cut_at           = ref_word(2);
    back_at          = ref_word(3);
    model_done       = ref_word(4);
    model_restart    = ref_word(5);
    model_done_again = ref_word(6);
    pair             = ref_word(7);
    loads_owed       = ref_word(11);
    turn_mode        = ref_word(16) == 2;
    untrained_mode   = ref_word(16) == 3;
    model_restart_again = ref_word(17);
    thaw_at          = ref_word(18);
    cycle_limit      = n_symbols + 4000;
    $display("%0d symbols, vector seed %0d, pair %0d cut at %0d and back at %0d", n_symbols,
             vec_seed, pair, cut_at, back_at);
    $display("model: last load at EQ advance %0d, restart at %0d, %0d loads again by %0d",
             model_done, model_restart, loads_owed, model_done_again);

    ctl = '0;
    cfg = '0;
    cfg.rate = RATE_5G;
    cfg.role = ROLE_MASTER;
    cfg.gear[GEAR_FFE].shift_track = 5'(ref_word(9));
    cfg.gear[GEAR_DFE].shift_track = 5'(ref_word(9));
    ctl.state = ST_IDLE;
    ctl.rate = RATE_5G;
    ctl.tim_mode = TIM_OFF;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(ffe_taps[p] == unit_impulse() && dfe_taps[p] == '0,
            $sformatf("pair %0d taps are not the unit impulse and a zero DFE after reset", p));
    end

    // Latency of the FFE load port, measured after priming with a load and a load back. IDLE
    // holds the FFE at the unit impulse, so the loads are made in TIMING with every loop off.
    wait (in_index >= 200);
    @(negedge clk);
    ctl.state = ST_TIMING;
    ffe_load_taps = '0;
    for (int p = 0; p < NUM_PAIRS; p++) ffe_load_taps[p][MainTap+1] = FFE_COEF_W'(1 << 12);
    ffe_load = 1'b1;
    @(negedge clk);
    ffe_load = 1'b0;
    load_latency = 1;
    while (ffe_taps != ffe_load_taps && load_latency < 8) begin
      @(negedge clk);
      load_latency++;
    end
    check(ffe_taps == ffe_load_taps, "the FFE load port did not show the loaded taps");
    for (int p = 0; p < NUM_PAIRS; p++) ffe_load_taps[p] = unit_impulse();
    ffe_load = 1'b1;
    @(negedge clk);
    ffe_load = 1'b0;
    repeat (load_latency) @(negedge clk);
    check(ffe_taps == ffe_load_taps, "the FFE load port did not load the unit impulse back");
    $display("FFE load port: taps shown %0d cycles after the load cycle", load_latency);
    ctl.state = ST_IDLE;

    // EQ with the gears of the model
    wait (in_index >= eq_entry);
    @(negedge clk);
    ctl.state     = ST_EQ;
    ctl.ffe_adapt = 1'b1;
    ctl.dfe_adapt = 1'b1;
    ctl.mu_ffe    = 5'(ref_word(8));
    ctl.mu_dfe    = 5'(ref_word(8));
    in_eq         = 1'b1;
    if (turn_mode) begin
      for (int p = 0; p < NUM_PAIRS; p++) ffe_load_taps[p] = unit_impulse();
      ffe_load_taps[pair][MainTap] = FFE_COEF_W'(-(1 << FFE_COEF_FRAC));
      ffe_load = 1'b1;
      @(negedge clk);
      ffe_load = 1'b0;
    end
    $display("EQ entered at input symbol %0d", in_index);

    // The untrained pair is frozen, as the model's is, until shortly after its input is cut.
    if (untrained_mode) begin
      ctl.freeze[pair] = 1'b1;
      wait (in_index >= thaw_at);
      @(negedge clk);
      ctl.freeze[pair] = 1'b0;
      $display("pair %0d thawed at input symbol %0d", pair, in_index);
    end

    wait (in_index >= n_symbols - 64);
    @(negedge clk);
    last_out = int'(out_count) - 8;

    // RESTART AT THE PORTS
    // Exactly one restart, of the pair whose input was cut, at the window end where the model
    // restarted it, or two of the untrained pair. The FFE taps of a restart are written as a
    // load writes them, so the restart cycle lies load_latency cycles ahead of the first cycle
    // that shows them.
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p != pair || turn_mode) begin
        check(restart_count[p] == 0, $sformatf("pair %0d restarted %0d times", p, restart_count[p]));
      end
      if (p != pair || !turn_mode) begin
        check(turn_count[p] == 0, $sformatf("pair %0d turned %0d times", p, turn_count[p]));
      end
    end
    if (untrained_mode) begin
      check(restart_count[pair] == 2, $sformatf("pair %0d restarted %0d times, twice expected", pair,
                                                restart_count[pair]));
    end else if (!turn_mode) begin
      check(restart_count[pair] == 1, $sformatf("pair %0d restarted %0d times, once expected", pair,
                                                restart_count[pair]));
    end
    if (!turn_mode && restart_count[pair] >= 1) begin
      diff = restart_advance[pair] - model_restart;
      $display("restart of pair %0d at EQ advance %0d, model %0d (%0d)", pair,
               restart_advance[pair], model_restart, diff);
      check(diff >= -RestartTolerance && diff <= RestartTolerance, $sformatf(
            "restart %0d advances from the model's window end", diff));
      restart_cycle_expected = restart_cycle[pair] - load_latency;
      $display("design restart strobe at cycle %0d, restart cycle from the ports %0d",
               internal_restart_cycle, restart_cycle_expected);
      // done_at_restart holds start_done_o of the cycles up to the first one with the new taps
      check(done_at_restart[load_latency] == 1'b0, $sformatf(
            "start_done_o high in the restart cycle (last cycles %b, newest last)", done_at_restart));
      check(done_at_restart[load_latency+1] == (model_done >= 0), $sformatf(
            "start_done_o %0s before the restart window ended (last cycles %b)",
            (model_done >= 0) ? "low" : "high", done_at_restart));
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (p != pair) begin
          check(ffe_step_at_restart[p] <= FfeStepLimit && dfe_step_at_restart[p] <= DfeStepLimit,
                $sformatf("pair %0d taps stepped by %0d and %0d LSB across the restart", p,
                          ffe_step_at_restart[p], dfe_step_at_restart[p]));
        end
      end
    end

    // The untrained count starts again at the restart by the correlation rule, so the pair
    // restarts once more where the model's count reaches its fourth untrained window end.
    if (untrained_mode && restart_count[pair] >= 2) begin
      diff = restart_again_advance - model_restart_again;
      $display("second restart of pair %0d at EQ advance %0d, model %0d (%0d)", pair,
               restart_again_advance, model_restart_again, diff);
      check(diff >= -RestartTolerance && diff <= RestartTolerance, $sformatf(
            "second restart %0d advances from the model's window end", diff));
    end

    // TURN AT THE PORTS
    // Exactly one turn, at the first window end: the FFE negated, saturating at the top code,
    // within the LMS steps of one cycle, and the DFE kept. The start is not yet done then.
    if (turn_mode) begin
      check(turn_count[pair] == 1, $sformatf("pair %0d turned %0d times, once expected", pair,
                                             turn_count[pair]));
      if (turn_count[pair] >= 1) begin
        diff = turn_advance - model_restart;
        $display("turn of pair %0d at EQ advance %0d, model %0d (%0d), design strobe at cycle %0d",
                 pair, turn_advance, model_restart, diff, internal_restart_cycle);
        check(diff >= -RestartTolerance && diff <= RestartTolerance, $sformatf(
              "turn %0d advances from the model's window end", diff));
        check(turn_distance_seen <= FfeStepLimit, $sformatf(
              "turned FFE %0d LSB from the negated taps", turn_distance_seen));
        check(turn_dfe_step <= DfeStepLimit, $sformatf(
              "DFE stepped by %0d LSB across the turn", turn_dfe_step));
        check(done_at_turn == '0, $sformatf("start_done_o high around the turn (%b)", done_at_turn));
      end
    end

    // START OWED AGAIN
    // Done rises after the eight loads, falls in the restart cycle and rises again only once the
    // restarted pair has had its passes again.
    // With a solve in flight at the restart, done rises once, after the owed passes. The
    // untrained pair is restarted before its passes are given, so done never rises.
    if (untrained_mode) begin
      check(done_rises == 0, $sformatf("start_done_o rose %0d times, never expected", done_rises));
      check(start_done === 1'b0, "start_done_o high at the end");
    end else if (model_done >= 0) begin
      check(done_rises == 2 && done_falls == 1, $sformatf(
            "start_done_o rose %0d and fell %0d times, 2 and 1 expected", done_rises, done_falls));
      if (done_rise_advance[0] >= 0) begin
        diff = done_rise_advance[0] - model_done;
        $display("first done at EQ advance %0d, model %0d (%0d)", done_rise_advance[0],
                 model_done, diff);
        check(diff >= -DoneTolerance && diff <= DoneTolerance, $sformatf(
              "first done %0d advances from the model", diff));
      end
    end else begin
      check(done_rises == 1 && done_falls == 0, $sformatf(
            "start_done_o rose %0d and fell %0d times, 1 and 0 expected", done_rises, done_falls));
      check(done_rise_advance[0] > model_restart, "start_done_o rose before the restart");
    end
    if (done_rises >= 1 && !untrained_mode) begin
      last_rise = done_rise_advance[(done_rises > 1) ? 1 : 0];
      diff = last_rise - model_done_again;
      $display("done after the restart at EQ advance %0d, model %0d (%0d)", last_rise,
               model_done_again, diff);
      check(diff >= -DoneTolerance && diff <= DoneTolerance, $sformatf(
            "done after the restart %0d advances from the model", diff));
    end
    if (!untrained_mode) check(start_done === 1'b1, "start_done_o low at the end");

    // DECISIONS
    // The other pairs follow the partner throughout. The cut pair follows it up to the cut and
    // again once it has trained from the unit impulse. The turned pair decides inverted up to
    // the turn and the right way up from shortly after it. The untrained pair follows nothing.
    find_offsets(turn_mode ? NUM_PAIRS'(1 << pair) : '0);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (p == pair && turn_mode) begin
        check_decisions(p, CheckFrom, eq_entry + model_restart - CutMargin - 64, 1'b1);
        check_decisions(p, eq_entry + model_restart + RetrainLen, last_out);
      end else if (p == pair && untrained_mode) begin
        $display("pair %0d: noise alone, decisions not checked", p);
      end else if (p == pair) begin
        check_decisions(p, CheckFrom, cut_at - CutMargin - 64);
        check_decisions(p, back_at + RetrainLen, last_out);
      end else begin
        check_decisions(p, CheckFrom, last_out);
      end
      $display("pair %0d: MSE %h, long-term %h at the end", p, mse[p], mse_lt[p]);
    end

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

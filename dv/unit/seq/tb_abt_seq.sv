// Testbench of the sequencer: training walk, capture, fast retrain and fallback.
module tb_abt_seq;
  import abt_pkg::*;

  localparam int TimeoutCycles = 600000;
  // The 4 us of the fast retrain are 1,536 cycles at 5G by the requirement's own figure and
  // 1,600 cycles of 400 MHz at 2.5G.
  localparam int FastRetrainLimit5g = 1536;
  localparam int FastRetrainLimit2g5 = 1600;
  // The store's slowest restore, request to pass: 14 blocks at 5G and 7 at 2.5G.
  localparam int StorePassCycles = 896;
  // The fewest blocks that outlast the receive pipeline after a pass (372 cycles at 5G and 501
  // at 2.5G in the sequencer note).
  localparam int RefillBlocks5g = 6;
  localparam int RefillBlocks2g5 = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;

  always #1.25ns clk = !clk;

  // DUT

  cfg_t                 cfg;
  cmd_t                 cmd;
  logic [NUM_PAIRS-1:0] clip;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse, mse_lt, mse_block, mse_ref;
  logic start_done = 1'b0;
  logic freq_lock, thp_armed, thp_precoding, rx_precode, rx_strobe, pcs_retrain;
  logic snap_busy, snap_valid, snap_done, snap_swept, snap_pass, snap_refuse;
  logic snap_capture, snap_restore, snap_abort;
  timebase_t                timebase;
  ctl_t                     ctl;
  logic                     agc_average;
  logic       [NUM_IRQ-1:0] irq;
  seq_state_e               state;

  abt_seq u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .cmd_i           (cmd),
      .clip_i          (clip),
      .mse_i           (mse),
      .mse_lt_i        (mse_lt),
      .mse_block_i     (mse_block),
      .eq_start_done_i (start_done),
      .freq_lock_i     (freq_lock),
      .thp_armed_i     (thp_armed),
      .thp_precoding_i (thp_precoding),
      .pcs_rx_precode_i(rx_precode),
      .pcs_rx_strobe_i (rx_strobe),
      .pcs_retrain_i   (pcs_retrain),
      .snap_busy_i     (snap_busy),
      .snap_valid_i    (snap_valid),
      .snap_done_i     (snap_done),
      .snap_swept_i    (snap_swept),
      .snap_pass_i     (snap_pass),
      .snap_refuse_i   (snap_refuse),
      .snap_mse_ref_i  (mse_ref),
      .snap_capture_o  (snap_capture),
      .snap_restore_o  (snap_restore),
      .snap_abort_o    (snap_abort),
      .timebase_o      (timebase),
      .ctl_o           (ctl),
      .agc_average_o   (agc_average),
      .irq_event_o     (irq),
      .link_state_o    (state)
  );

  // The deskewed RX strobe runs at 2.5G in the phase opposite to the symbol
  // enable, so an announcement is taken on the strobe and not on sym_en.
  assign rx_strobe = (timebase.rate == RATE_5G) || timebase.cycle[0];

  always @(posedge clk) begin
    cycles++;
    if (cycles > TimeoutCycles) begin
      $display("ERROR: watchdog expired after %0d cycles in %s", cycles, state.name());
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  function automatic int block_cycles();
    return (timebase.rate == RATE_5G) ? 64 : 128;
  endfunction

  function automatic int refill_blocks();
    return (timebase.rate == RATE_5G) ? RefillBlocks5g : RefillBlocks2g5;
  endfunction

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR: %s (cycle %0d, state %s)", message, cycles, state.name());
    end
  endtask

  // SNAPSHOT STORE MODEL

  // The store issues one capture job per active partition and block, and the
  // last record lands two blocks after the last job. That is 58 blocks at 5G
  // with every partition active.
  function automatic int capture_cycles();
    int echo = (ctl.rate == RATE_5G) ? int'(ctl.echo_parts) : (int'(ctl.echo_parts) + 1) / 2;
    int lanes = NUM_PAIRS * (echo + ((ctl.rate == RATE_5G) ? 6 : 3));
    return (lanes + 2) * block_cycles() + 40;
  endfunction

  // The model ends its capture sweeps this many blocks before the last record lands.
  localparam int SweptTailBlocks = 3;

  function automatic int capture_lead();
    return (ctl.rate == RATE_5G) ? 5 : 2;
  endfunction

  int restore_cycles = StorePassCycles;
  bit refuse_next = 1'b0;
  int store_timer = 0;
  bit store_capturing = 1'b0;
  bit store_restoring = 1'b0;
  int captures = 0;
  int restores = 0;
  int aborts = 0;

  // Registered like the store, so the monitor reads settled values at the falling edge
  always @(posedge clk) begin
    snap_done   <= 1'b0;
    snap_pass   <= 1'b0;
    snap_refuse <= 1'b0;
    if (!rst_n) begin
      store_capturing = 1'b0;
      store_restoring = 1'b0;
      snap_busy <= 1'b0;
      snap_swept <= 1'b0;
    end else begin
      if (snap_abort) begin
        aborts++;
        if (store_capturing) snap_valid <= 1'b0;
        store_capturing = 1'b0;
        store_restoring = 1'b0;
      end
      if (store_timer > 0) store_timer--;
      if (store_capturing && store_timer == 0) begin
        store_capturing = 1'b0;
        snap_done  <= 1'b1;
        snap_valid <= 1'b1;
      end
      if (store_restoring && store_timer == 0) begin
        store_restoring = 1'b0;
        snap_pass   <= !refuse_next;
        snap_refuse <= refuse_next;
      end
      if (snap_capture) begin
        check(!store_capturing && !store_restoring, "capture requested while the store is busy");
        captures++;
        store_capturing = 1'b1;
        store_timer     = capture_cycles() - 1;
        snap_valid <= 1'b0;
      end
      if (snap_restore) begin
        check(!store_capturing && !store_restoring, "restore requested while the store is busy");
        check(snap_valid, "restore requested without a valid snapshot");
        restores++;
        store_restoring = 1'b1;
        store_timer     = refuse_next ? 200 : restore_cycles - 2;
      end
      snap_busy <= store_capturing || store_restoring;
      snap_swept <= store_capturing && (store_timer <= SweptTailBlocks * block_cycles());
      // A set is restored only in the training it was captured in
      if (ctl.pipe_restart) snap_valid <= 1'b0;
    end
  end

  // MONITOR

  seq_state_e last_state = ST_IDLE;
  int         entry_epoch = 0;
  int         entry_cycle = 0;
  bit         came_from_restore = 1'b0;
  int         irq_count                [NUM_IRQ];
  bit         monitor_ctl = 1'b0;

  // A stop command was taken in the last cycle
  bit         stop_prev = 1'b0;

  always @(posedge clk) stop_prev <= cmd.stop && (state != ST_IDLE) && !stop_prev;

  // The control word follows the store's end of sweeps one cycle late.
  bit swept_prev = 1'b0;
  always @(posedge clk) swept_prev <= snap_swept;

  // Every capture starts after the lead of held constraint launches, counted at block starts
  // up to and including the boundary block.
  int hold_run = 0;
  always @(negedge clk) begin
    if (rst_n && timebase.blk_start) hold_run = ctl.con_hold ? hold_run + 1 : 0;
    if (rst_n && snap_capture) begin
      check(ctl.con_hold && hold_run >= capture_lead() + 1, $sformatf(
            "capture after %0d held blocks, lead %0d", hold_run, capture_lead()));
    end
  end

  // The loops freeze in a capture boundary cycle before the store is started in
  // the next one. The monitor accepts such a freeze at a block start and checks
  // in the next cycle that a capture started or a request cancelled it.
  bit boundary_freeze = 1'b0;
  bit request_at_edge = 1'b0;

  always @(posedge clk) request_at_edge <= cmd.retrain || pcs_retrain || cmd.stop;

  // A capture needs a command taken in DATA or the periodic request. A command is
  // dropped when DATA is left and used up by the capture it starts.
  bit capture_asked = 1'b0;

  always @(posedge clk) begin
    if (snap_capture) check(capture_asked || cfg.capture_auto, "capture without a request");
    if (!rst_n || state != ST_DATA || snap_capture) capture_asked <= 1'b0;
    else if (cmd.capture) capture_asked <= 1'b1;
  end

  function automatic int blocks_in_state();
    return int'(16'(timebase.epoch - 16'(entry_epoch)));
  endfunction

  function automatic logic [4:0] expected_shift(gear_e gear, int blocks);
    gear_t schedule = cfg.gear[gear];
    if (state == ST_DATA) begin
      // Re-convergence gear: twice the tracking step for 16 blocks after a restore
      if (came_from_restore && blocks < 16 && schedule.shift_track != 0)
        return schedule.shift_track - 5'd1;
      return schedule.shift_track;
    end
    if (state == ST_NEXT && gear == GEAR_ECHO) return schedule.shift1;
    if (state == ST_EXCHANGE && gear inside {GEAR_TKP, GEAR_TKI, GEAR_FFE, GEAR_DFE})
      return schedule.shift_track;
    return (blocks < 16 * schedule.dur0) ? schedule.shift0 : schedule.shift1;
  endfunction

  int agc_averages = 0;

  // Control word of the state table, outside captures
  task automatic check_ctl(bit entry);
    bit slave = ctl.role == ROLE_SLAVE;
    bit frozen = ((store_capturing || snap_capture || snap_done) && !swept_prev && !snap_abort) ||
        (state == ST_RESTORE) || stop_prev;
    int blocks = blocks_in_state();
    int average_blocks;
    ctl_t expect_ctl = '0;
    logic expect_agc_average = 1'b0;
    expect_ctl.tx_silent = state inside {ST_IDLE, ST_LISTEN, ST_SILENT};
    expect_ctl.dc_adapt = (state == ST_LISTEN && slave) || state inside {ST_AGC, ST_DATA};
    expect_ctl.agc_adapt = (state == ST_TIMING || (state == ST_LISTEN && slave)) &&
        blocks < cfg.agc_blocks;
    // the held gain is averaged over the last 2^k blocks, k as large as fits half the window
    average_blocks = 0;
    for (int size = 1; size <= 32 && 2 * size <= int'(cfg.agc_blocks); size *= 2) begin
      average_blocks = size;
    end
    expect_agc_average = expect_ctl.agc_adapt && (average_blocks > 0) &&
        (blocks >= int'(cfg.agc_blocks) - average_blocks);
    expect_ctl.echo_adapt = state inside {ST_ECHO, ST_NEXT, ST_DATA};
    expect_ctl.next_adapt = state inside {ST_NEXT, ST_DATA};
    expect_ctl.ffe_adapt  = (state == ST_LISTEN && slave) ||
        state inside {ST_TIMING, ST_EQ, ST_EXCHANGE, ST_DATA};
    expect_ctl.dfe_adapt = (state == ST_LISTEN && slave) ||
        state inside {ST_TIMING, ST_EQ, ST_EXCHANGE};
    expect_ctl.err_src = (state inside {ST_DATA, ST_RESTORE}) ? ERR_SLICER : ERR_CANCELLED;
    if (!slave || state inside {ST_IDLE, ST_SILENT}) expect_ctl.tim_mode = TIM_OFF;
    else if (state == ST_LISTEN) expect_ctl.tim_mode = TIM_ACQUIRE;
    else if (state inside {ST_AGC, ST_ECHO, ST_NEXT, ST_RESTORE})
      expect_ctl.tim_mode = TIM_HOLD_FREQ;
    else if (state == ST_TIMING) expect_ctl.tim_mode = TIM_PHASE;
    else expect_ctl.tim_mode = TIM_TRACK;
    boundary_freeze = !frozen && !entry && (state == ST_DATA) && (timebase.cycle == 0) &&
        (ctl.freeze == '1) && !ctl.echo_adapt;
    if (boundary_freeze) frozen = 1'b1;
    if (frozen) begin
      {expect_ctl.dc_adapt, expect_ctl.agc_adapt, expect_ctl.echo_adapt, expect_ctl.next_adapt,
       expect_ctl.ffe_adapt, expect_ctl.dfe_adapt} = '0;
      expect_agc_average = 1'b0;
      if (expect_ctl.tim_mode != TIM_OFF) expect_ctl.tim_mode = TIM_HOLD_FREQ;
    end
    expect_ctl.pipe_restart = entry && state inside {ST_LISTEN, ST_AGC};
    expect_ctl.thp_disarm   = entry && state inside {ST_IDLE, ST_LISTEN, ST_AGC};
    expect_ctl.dfe_export   = entry && state == ST_EXCHANGE;

    check(ctl.state == state, "ctl.state differs from link_state");
    check(ctl.tx_silent == expect_ctl.tx_silent, "tx_silent");
    check(
        {ctl.dc_adapt, ctl.agc_adapt, ctl.echo_adapt, ctl.next_adapt, ctl.ffe_adapt,
           ctl.dfe_adapt} == {expect_ctl.dc_adapt, expect_ctl.agc_adapt, expect_ctl.echo_adapt,
                              expect_ctl.next_adapt, expect_ctl.ffe_adapt, expect_ctl.dfe_adapt},
        $sformatf(
        "adapt enables %b, expected %b in block %0d",
        {
          ctl.dc_adapt, ctl.agc_adapt, ctl.echo_adapt, ctl.next_adapt, ctl.ffe_adapt, ctl.dfe_adapt
        },
        {
          expect_ctl.dc_adapt,
          expect_ctl.agc_adapt,
          expect_ctl.echo_adapt,
          expect_ctl.next_adapt,
          expect_ctl.ffe_adapt,
          expect_ctl.dfe_adapt
        },
        blocks
        ));
    check(agc_average == expect_agc_average,
          $sformatf("AGC average %b in block %0d", agc_average, blocks));
    agc_averages += int'(agc_average);
    check(ctl.err_src == expect_ctl.err_src, "error source");
    check(ctl.tim_mode == expect_ctl.tim_mode, $sformatf("tim_mode %s", ctl.tim_mode.name()));
    check(
        {ctl.pipe_restart, ctl.thp_disarm, ctl.dfe_export} ==
          {expect_ctl.pipe_restart, expect_ctl.thp_disarm, expect_ctl.dfe_export},
        "entry pulses");
    if (frozen) check(ctl.freeze == '1, "freeze during a capture or restore");
    check(ctl.mu_echo == expected_shift(GEAR_ECHO, blocks), "mu_echo");
    check(ctl.mu_next == expected_shift(GEAR_NEXT, blocks), "mu_next");
    check(ctl.mu_ffe == expected_shift(GEAR_FFE, blocks), "mu_ffe");
    check(ctl.mu_dfe == expected_shift(GEAR_DFE, blocks), "mu_dfe");
    check(ctl.tim_kp == expected_shift(GEAR_TKP, blocks), "tim_kp");
    check(ctl.rate == timebase.rate, "ctl rate and time base rate");
  endtask

  // The restore streams own their transform paths from RESTORE entry to the block end of the pass.
  bit paths_expected = 1'b0;
  bit pass_in_block = 1'b0;
  bit paths_before = 1'b0;
  int load_aborts = 0;
  int pass_cycle = 0;

  task automatic check_restore_paths(bit entry);
    if (state != ST_RESTORE) paths_expected = 1'b0;
    else if (entry) paths_expected = snap_restore;
    else if (timebase.blk_start && pass_in_block) paths_expected = 1'b0;
    if (timebase.blk_start) pass_in_block = 1'b0;
    if (snap_pass) begin
      pass_in_block = 1'b1;
      pass_cycle = cycles;
    end
    check(ctl.restore_paths == paths_expected, $sformatf(
          "restore_paths %0b, expected %0b", ctl.restore_paths, paths_expected));
    // Leaving RESTORE before the pass drops the restore jobs with a pulse in the first cycle
    // of the new state.
    check(ctl.restore_abort == (paths_before && (state != ST_RESTORE)), $sformatf(
          "restore_abort %0b, restore paths %0b before", ctl.restore_abort, paths_before));
    if (ctl.restore_abort) load_aborts++;
    paths_before = ctl.restore_paths;
  endtask

  bit timebase_started;

  always @(posedge clk or negedge rst_n) begin
    timebase_started <= rst_n;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit entry = state != last_state;
      for (int bit_index = 0; bit_index < NUM_IRQ; bit_index++) begin
        if (irq[bit_index]) irq_count[bit_index]++;
      end
      if (entry) begin
        check(timebase.blk_start || state == ST_IDLE, "state change outside a block start");
        came_from_restore = last_state == ST_RESTORE;
        entry_epoch       = timebase.epoch;
        entry_cycle       = cycles;
        $display("%8d: %s -> %s (rate %s)", cycles, last_state.name(), state.name(),
                 timebase.rate.name());
      end
      if (monitor_ctl && (state == ST_DATA) && (timebase.cycle == 1)) begin
        if (snap_capture) begin
          check(boundary_freeze, "capture not frozen from its boundary cycle");
        end else if (boundary_freeze) begin
          check(request_at_edge, "loops frozen at a block start without a capture");
        end
      end
      if (monitor_ctl) check_ctl(entry);
      check_restore_paths(entry);
      check(timebase.blk_start == (timebase.cycle == 0), "blk_start");
      // The time base parks with the symbol enable low until its first edge after reset.
      if (timebase_started) begin
        check(timebase.sym_en == (timebase.rate == RATE_5G || !timebase.cycle[0]), "sym_en");
      end else begin
        check(!timebase.sym_en, "sym_en before the first edge after reset");
      end
      last_state = state;
    end
  end

  // DRIVERS

  task automatic pulse(string name);
    @(negedge clk);
    case (name)
      "start":   cmd.start = 1'b1;
      "proceed": cmd.proceed = 1'b1;
      "stop":    cmd.stop = 1'b1;
      "retrain": cmd.retrain = 1'b1;
      "capture": cmd.capture = 1'b1;
      "pcs":     pcs_retrain = 1'b1;
      default:   rx_precode = 1'b1;
    endcase
    @(negedge clk);
    cmd         = '0;
    pcs_retrain = 1'b0;
    rx_precode  = 1'b0;
  endtask

  // One-cycle RX announcement, on an RX strobe or between two
  task automatic announce(bit on_strobe);
    do @(negedge clk); while (rx_strobe != on_strobe);
    rx_precode = 1'b1;
    @(negedge clk);
    rx_precode = 1'b0;
  endtask

  // PRECODE LEAD
  // The announcement is placed so that its PRECODE_LEAD-th symbol enable falls in the cycle before
  // the last one of a block, the latest that lets EXCHANGE end with that block, or just after it.
  // Trainings alternate between the two.
  bit lead_late = 1'b0;
  int lead_cases[2][2];  // [rate is 2.5G][late]

  function automatic int lead_position();
    if (timebase.rate == RATE_5G) return lead_late ? 63 : 62;
    return lead_late ? 1 : 127;
  endfunction

  // Follows the cycles after the announcement and checks that EXCHANGE ends at the first block end
  // whose last cycle comes after PRECODE_LEAD symbol enables, counted from the cycle after the
  // announcing one. Returns in the second cycle of DATA, as wait_state does.
  task automatic follow_lead(int announced_at);
    int passed = 0;
    bit due = 1'b0;
    int limit = cycles + PRECODE_LEAD * 2 + 4 * 128;
    forever begin
      if (due) begin
        check(state == ST_DATA, $sformatf("DATA not entered at the block end after %0d symbols",
                                          passed));
        break;
      end
      if (state != ST_EXCHANGE || cycles > limit) begin
        check(1'b0, $sformatf("EXCHANGE left %0d cycles and %0d symbols after the announcement",
                              cycles - announced_at, passed));
        break;
      end
      if (int'(timebase.cycle) == block_cycles() - 1 && passed >= PRECODE_LEAD) due = 1'b1;
      if (timebase.sym_en) passed++;
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  task automatic wait_state(seq_state_e target, int max_blocks, string what);
    int waited = 0;
    int limit = max_blocks * 128 + 2;
    while (state != target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(state == target, $sformatf("%s: %s not reached", what, target.name()));
    @(negedge clk);
  endtask

  task automatic wait_blocks(int count);
    repeat (count) begin
      do @(negedge clk); while (!timebase.blk_start);
    end
  endtask

  task automatic expect_stay(seq_state_e target, int count, string what);
    repeat (count) begin
      wait_blocks(1);
      check(state == target, $sformatf("%s: left %s", what, target.name()));
    end
  endtask

  // Cycles at which the last cycle of the running block is seen
  task automatic wait_block_last();
    do @(negedge clk); while (timebase.cycle != ((timebase.rate == RATE_5G) ? 63 : 127));
  endtask

  // Training walk from IDLE to DATA with the stimuli of a cooperating partner
  task automatic train(role_e role, rate_e rate);
    int blocks;
    cfg.role = role;
    cfg.rate = rate;
    freq_lock = 1'b0;
    start_done = 1'b0;
    mse = {NUM_PAIRS{16'd3000}};
    mse_lt = {NUM_PAIRS{16'd3000}};
    pulse("start");
    if (role == ROLE_SLAVE) begin
      wait_state(ST_LISTEN, 2, "start");
      check(timebase.rate == rate, "rate applied on entry to LISTEN");
      check(ctl.agc_adapt, "AGC idle on entry to LISTEN");
      pulse("proceed");
      expect_stay(ST_LISTEN, 5, "proceed without lock");
      check(!ctl.agc_adapt, "AGC still adapting after agc_blocks in LISTEN");
      freq_lock = 1'b1;
    end
    wait_state(ST_AGC, 2, "start or proceed");
    check(timebase.rate == rate, "rate on entry to AGC");
    blocks = cycles;
    wait_state(ST_ECHO, cfg.agc_blocks + 1, "AGC");
    check((cycles - blocks) == cfg.agc_blocks * ((rate == RATE_5G) ? 64 : 128), $sformatf(
          "AGC lasted %0d cycles", cycles - blocks));
    blocks = cycles;
    wait_state(ST_NEXT, 40, "echo schedule");
    check(
        (cycles - blocks) == 16 * (cfg.gear[GEAR_ECHO].dur0 + cfg.gear[GEAR_ECHO].dur1) *
          ((rate == RATE_5G) ? 64 : 128),
        "ECHO length");
    if (role == ROLE_MASTER) begin
      // A proceed in the last cycle of NEXT is not carried into SILENT
      wait_blocks(16 * (cfg.gear[GEAR_NEXT].dur0 + cfg.gear[GEAR_NEXT].dur1) - 1);
      wait_block_last();
      cmd.proceed = 1'b1;
      @(negedge clk);
      cmd.proceed = 1'b0;
      check(state == ST_SILENT, "NEXT length");
      expect_stay(ST_SILENT, 2, "silent without proceed");
      pulse("proceed");
    end
    wait_state(ST_TIMING, 40, "NEXT schedule or proceed");
    wait_state(ST_EQ, 40, "timing");
    announce(1'b1);
    expect_stay(ST_EQ, 2, "MSE above threshold");

    // EQ waits for both averages of every pair, and the threshold itself is not below it
    mse = {NUM_PAIRS{16'd200}};
    expect_stay(ST_EQ, 2, "long-term MSE above threshold");
    mse_lt = {NUM_PAIRS{16'd200}};
    mse_lt[2] = cfg.mse_eq_threshold;
    expect_stay(ST_EQ, 2, "long-term MSE of pair 2 at threshold");
    mse_lt[2] = 16'd200;
    mse[1] = cfg.mse_eq_threshold;
    expect_stay(ST_EQ, 2, "MSE of pair 1 at threshold");
    mse[1] = cfg.mse_eq_threshold - 1'b1;
    mse_lt[3] = cfg.mse_eq_threshold - 1'b1;
    expect_stay(ST_EQ, 2, "MSE below threshold before the equalizer start's last load");
    start_done = 1'b1;
    wait_state(ST_EXCHANGE, 2, "MSE below threshold after the last load");
    mse = {NUM_PAIRS{16'd200}};
    mse_lt = {NUM_PAIRS{16'd200}};

    // Precoder exchange: commit, swap at the first precoded symbol, RX announcement
    wait_blocks(1);
    thp_armed = 1'b1;
    wait_blocks(1);
    expect_stay(ST_EXCHANGE, 1, "armed, not swapped");
    thp_armed     = 1'b0;
    thp_precoding = 1'b1;
    expect_stay(ST_EXCHANGE, 1, "no RX announcement");

    // An announcement in EQ or off the strobe is ignored, so the markers wait
    // for the one on the strobe and a later one does not move DATA.
    if (rate == RATE_2G5) begin
      announce(1'b0);
    end
    expect_stay(ST_EXCHANGE, PRECODE_LEAD / 64 + 2, "announcement in EQ or off the strobe");
    do @(negedge clk); while (!(rx_strobe && int'(timebase.cycle) == lead_position()));
    rx_precode = 1'b1;
    blocks = cycles;
    @(negedge clk);
    rx_precode = 1'b0;
    fork
      begin
        repeat (300) @(negedge clk);
        announce(1'b1);
      end
    join_none
    follow_lead(blocks);
    lead_cases[rate == RATE_2G5][lead_late]++;
    lead_late = !lead_late;
  endtask

  // Request to DATA through a restore, in cycles
  task automatic fast_retrain(string source, int phase, output int latency);
    int start;
    wait_blocks(1);
    repeat (phase) @(negedge clk);
    start = cycles;
    pulse(source);
    wait_state(ST_RESTORE, 2, "retrain request");
    wait_state(ST_DATA, 40, "restore");
    latency = cycles - start;
    check(cycles - pass_cycle == refill_blocks() * block_cycles() + 2, $sformatf(
          "DATA %0d cycles after the pass, expected %0d refill blocks", cycles - pass_cycle,
          refill_blocks()));
  endtask

  // TESTS

  task automatic test_slave_training();
    int before_lock;
    train(ROLE_SLAVE, RATE_2G5);
    @(negedge clk);
    check(irq_count[IRQ_FREQ_LOCK] == 1, "frequency lock event");
    check(irq_count[IRQ_DATA_UP] == 1, "data-up event");
  endtask

  task automatic test_capture();
    int start;
    int data_up = irq_count[IRQ_CAPTURE_DONE];

    // A frozen pair delays a commanded capture until its hold ends
    clip[2] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    check(ctl.freeze[2] && !ctl.freeze[1], "clip freezes its own pair");
    clip[2] = 1'b0;
    pulse("capture");
    expect_stay(ST_DATA, hold_length(), "capture during hold");
    check(captures == 0, "capture started during a hold");
    check(ctl.con_hold, "constraint launches not held for a commanded capture");
    wait_blocks(capture_lead() - hold_length());
    check(captures == 0, "capture started before its lead");
    wait_blocks(1);
    repeat (2) @(negedge clk);
    check(captures == 1, "capture after the hold and the lead");
    check(store_capturing, "capture running");
    wait_state(ST_DATA, 1, "capture");
    while (store_capturing) @(negedge clk);
    repeat (2) @(negedge clk);
    check(irq_count[IRQ_CAPTURE_DONE] == data_up + 1, "capture-done event");
    check(ctl.ffe_adapt, "adaptation resumes after the capture");

    // A periodic capture at an unhealthy boundary waits for the next period
    cfg.capture_period = 10;
    cfg.capture_auto = 1'b1;
    mse[1] = 16'd550;  // over the capture margin, under the jump margin
    wait_blocks(25);
    check(captures == 1, "periodic capture with MSE away from its long-term value");
    mse[1] = 16'd200;
    wait_blocks(12);
    check(captures == 2, "periodic capture at a healthy boundary");
    cfg.capture_auto = 1'b0;
    while (store_capturing) @(negedge clk);

    // A command that meets unhealthy block ends long after its lead starts at the first
    // healthy one, with the launches held meanwhile
    mse[1] = 16'd550;
    pulse("capture");
    wait_blocks(12);
    check(captures == 2, "commanded capture with MSE away from its long-term value");
    check(ctl.con_hold, "launches not held while a command waits");
    mse[1] = 16'd200;
    wait_blocks(1);
    repeat (2) @(negedge clk);
    check(captures == 3, "commanded capture at the first healthy block end after a long wait");
    while (store_capturing) @(negedge clk);
  endtask

  task automatic test_restore(rate_e rate);
    int latency;
    int worst = 0;
    int phases[3] = '{0, 30, (rate == RATE_5G) ? 62 : 126};
    foreach (phases[index]) begin
      fast_retrain((index % 2) ? "retrain" : "pcs", phases[index], latency);
      worst = (latency > worst) ? latency : worst;
      @(negedge clk);
      check(irq_count[IRQ_RESTORE_DONE] > 0, "restore-done event");
      wait_blocks(2);
      check(state == ST_DATA, "post-restore check failed with MSE at its reference");
      wait_blocks(cfg.restore_window);
    end
    $display("fast retrain at %s: worst %0d cycles from request to DATA", rate.name(), worst);
    check(worst <= ((rate == RATE_5G) ? FastRetrainLimit5g : FastRetrainLimit2g5), $sformatf(
          "fast retrain took %0d cycles at %s", worst, rate.name()));
  endtask

  task automatic test_check_failure();
    int fails = irq_count[IRQ_MSE_CHECK_FAIL];
    int latency;
    mse_ref = {NUM_PAIRS{16'd100}};
    mse     = {NUM_PAIRS{16'd500}};
    fast_retrain("pcs", 5, latency);
    wait_state(ST_LISTEN, cfg.restore_window + 2, "failed post-restore check");
    check(irq_count[IRQ_MSE_CHECK_FAIL] == fails + 1, "MSE-check-fail event");
    check(ctl.tx_silent, "fallback silences the transmitter");
    mse_ref = {NUM_PAIRS{16'd200}};
    mse     = {NUM_PAIRS{16'd200}};
  endtask

  task automatic test_retrain_during_check();
    int latency;
    int fallbacks = irq_count[IRQ_FALLBACK];
    mse = {NUM_PAIRS{16'd500}};
    fast_retrain("pcs", 3, latency);
    pulse("retrain");
    wait_state(ST_LISTEN, 2, "retrain before the post-restore check passed");
    check(irq_count[IRQ_FALLBACK] == fallbacks + 1, "fallback event");
    mse = {NUM_PAIRS{16'd200}};
  endtask

  task automatic test_refuse();
    int latency;
    int refused = irq_count[IRQ_RESTORE_REFUSED];
    int load_aborts_before = load_aborts;
    refuse_next = 1'b1;
    pulse("pcs");
    wait_state(ST_RESTORE, 2, "retrain");
    wait_state(ST_LISTEN, 10, "refused restore");
    check(irq_count[IRQ_RESTORE_REFUSED] == refused + 1, "restore-refused event");
    check(load_aborts == load_aborts_before + 1, "no restore abort on the fallback from RESTORE");
    check(!snap_valid, "snapshot still valid in the training after a refusal");
    refuse_next = 1'b0;
  endtask

  // Retrain requests in the last cycle of the block before a capture boundary, in
  // the boundary cycle itself and in the cycle after it
  task automatic test_capture_boundary();
    int restores_before = restores;
    int captures_before = captures;
    int start;

    while (store_capturing) @(negedge clk);
    wait_blocks(1);
    pulse("capture");
    wait_blocks(capture_lead());
    wait_block_last();
    cmd.retrain = 1'b1;
    @(negedge clk);
    cmd.retrain = 1'b0;
    check(!snap_capture, "capture started at a boundary with a retrain request");
    wait_state(ST_RESTORE, 1, "retrain before the boundary");
    check(captures == captures_before, "capture after a retrain in the boundary cycle");
    check(restores == restores_before + 1, "retrain before the boundary did not restore");
    wait_state(ST_DATA, 40, "restore");
    wait_blocks(cfg.restore_window + 1);

    // In the boundary cycle: counts as before it, the old snapshot is restored
    captures_before = captures;
    restores_before = restores;
    check(snap_valid, "no valid snapshot before the boundary-cycle request");
    wait_blocks(1);
    pulse("capture");
    wait_blocks(capture_lead() + 1);
    check(ctl.freeze == '1 && !ctl.echo_adapt, "loops not frozen in the capture boundary cycle");
    pcs_retrain = 1'b1;
    @(negedge clk);
    pcs_retrain = 1'b0;
    check(!snap_capture, "capture started after a retrain in its boundary cycle");
    check(ctl.echo_adapt, "freeze kept after the capture was cancelled");
    wait_state(ST_RESTORE, 1, "retrain in the boundary cycle");
    check(captures == captures_before, "capture after a retrain in the boundary cycle");
    check(restores == restores_before + 1, "retrain in the boundary cycle did not restore");
    check(snap_valid, "old snapshot lost by a retrain in the boundary cycle");
    wait_state(ST_DATA, 40, "restore");
    wait_blocks(cfg.restore_window + 1);

    // After the boundary: no verify or load, DATA after the refill, frozen until done
    captures_before = captures;
    restores_before = restores;
    while (store_capturing) @(negedge clk);
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    start = cycles;
    pcs_retrain = 1'b1;
    @(negedge clk);
    pcs_retrain = 1'b0;
    wait_state(ST_RESTORE, 1, "retrain after the boundary");
    wait_state(ST_DATA, refill_blocks() + 1, "skipped restore");
    $display("retrain after a capture boundary: %0d cycles to DATA", cycles - start);
    check(restores == restores_before, "restore requested after a capture boundary");
    check(cycles - start <= (refill_blocks() + 1) * block_cycles() + 1,
          "skipped restore too slow");
    check(store_capturing && ctl.freeze == '1 && !ctl.echo_adapt, "freeze kept until capture end");
    while (store_capturing) @(negedge clk);
    repeat (2) @(negedge clk);
    check(ctl.echo_adapt, "adaptation after the capture");
    wait_blocks(cfg.restore_window + 1);
  endtask

  // A retrain with a new rate enters RESTORE, starts no store job, and is refused
  // at the end of that block. A running capture is aborted.
  task automatic test_mode_change(bit with_capture, bit clip_in_restore = 1'b0);
    int    fallbacks = irq_count[IRQ_FALLBACK];
    int    refused = irq_count[IRQ_RESTORE_REFUSED];
    int    done = irq_count[IRQ_RESTORE_DONE];
    int    restores_before = restores;
    int    aborts_before = aborts;
    bit    valid_before;
    rate_e new_rate = (timebase.rate == RATE_5G) ? RATE_2G5 : RATE_5G;
    cfg.rate = new_rate;
    if (with_capture) begin
      pulse("capture");
      while (!snap_capture) @(negedge clk);
      repeat (10) @(negedge clk);
    end
    valid_before = snap_valid;
    check(valid_before || with_capture, "no valid snapshot before the mode change");
    pulse("retrain");
    wait_state(ST_RESTORE, 2, "retrain with a new rate");
    if (clip_in_restore) clip_across_rate_change();
    check(restores == restores_before, "restore started with a new rate");
    check(aborts == aborts_before + int'(with_capture), $sformatf(
          "%0d aborts on a mode change", aborts - aborts_before));
    wait_state(ST_LISTEN, 2, "refusal of a restore with a new rate");
    check(timebase.rate == new_rate, "new rate on entry to LISTEN");
    check(!snap_valid, "snapshot valid in the training after a mode change");
    check(irq_count[IRQ_RESTORE_REFUSED] == refused + 1, "restore-refused event on a mode change");
    check(irq_count[IRQ_FALLBACK] == fallbacks + 1, "fallback event on a mode change");
    check(irq_count[IRQ_RESTORE_DONE] == done, "restore-done event on a mode change");
  endtask

  task automatic test_timeout();
    int timeouts = irq_count[IRQ_TIMEOUT];
    cfg.limit_blocks = 10;
    freq_lock = 1'b1;
    pulse("proceed");
    wait_state(ST_ECHO, 10, "proceed");
    wait_state(ST_LISTEN, 12, "echo timeout");
    check(irq_count[IRQ_TIMEOUT] == timeouts + 1, "timeout event");
    cfg.limit_blocks = 300;
  endtask

  // MSE JUMP AND THAW
  // With the reset values of MSE_THRESH the highest block MSE seen on a healthy link (0x1076,
  // pair 1 of the 100 m link at 5G, long-term MSE 0x0701 to 0x07BD) stays under the level, and
  // a pair that has lost the partner (a third of a squared level) freezes. The later cases use
  // a floor under the EQ exit level, where a pair can settle between the two.
  task automatic test_mse_jump();
    localparam logic [15:0] EqReset = 16'h0A00;
    localparam logic [3:0] RatioReset = 4'hB;
    localparam logic [15:0] FloorReset = 16'h1000;
    localparam logic [15:0] Lost = 16'h5555;
    cfg_t saved = cfg;
    cfg.mse_eq_threshold = EqReset;
    cfg.mse_jump_ratio = RatioReset;
    cfg.mse_jump_floor = FloorReset;
    cfg.freeze_limit = '0;
    mse_lt = {NUM_PAIRS{16'h07BD}};
    mse = {NUM_PAIRS{16'h07BD}};
    mse_block = {NUM_PAIRS{16'h1076}};
    wait_blocks(hold_length() + 1);
    check(ctl.freeze == '0, "freeze on the highest healthy block MSE");
    // the level is registered, so the long-term MSE changes first
    mse_lt[2] = 16'h0900;
    mse[2] = 16'h0900;
    @(negedge clk);
    mse_block[2] = 16'h18C0;  // 2.75 times the long-term MSE, over the floor
    wait_blocks(1);
    check(ctl.freeze == '0, "freeze with the block MSE at its level");
    mse_block[2] = 16'h18C1;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b0100, "no freeze of pair 2 just over its level");
    mse_block[2] = 16'h0900;
    wait_blocks(hold_length() + 1);
    check(ctl.freeze == '0, "pair 2 still frozen after its hold");

    // lost signal, then back at the old level
    mse_lt[3] = 16'h0300;
    mse_block[3] = Lost;
    mse[3] = 16'h3000;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b1000, "no freeze of pair 3 with its block MSE at a third");
    mse_block[3] = 16'h0300;
    mse[3] = 16'h0300;
    wait_blocks(hold_length() - 1);
    check(ctl.freeze == 4'b1000, "pair 3 released before its hold ended");
    wait_blocks(2);
    check(ctl.freeze == '0, "pair 3 still frozen after its hold");

    // a jumped pair stays frozen until its short-term MSE has been under the EQ exit level
    // for a whole hold
    mse_block[3] = Lost;
    mse[3] = 16'h3000;
    repeat (3) @(negedge clk);
    mse_block[3] = 16'h0C00;
    mse[3] = EqReset;
    wait_blocks(hold_length() + 1);
    check(ctl.freeze == 4'b1000, "pair 3 thawed with its MSE at the EQ exit level");
    mse[3] = EqReset - 1'b1;
    mse_block[3] = 16'h0900;
    wait_blocks(hold_length() - 1);
    check(ctl.freeze == 4'b1000, "pair 3 released before a hold under the EQ exit level");
    wait_blocks(2);
    check(ctl.freeze == '0, "pair 3 still frozen after a hold under the EQ exit level");

    // settled between the level and the EQ exit: thaw, disarmed until the long-term MSE follows
    cfg.mse_jump_floor = 16'h0400;
    mse_lt[3] = 16'h0200;
    mse[3] = 16'h0200;
    mse_block[3] = 16'h0200;
    wait_blocks(1);
    mse_block[3] = Lost;
    mse[3] = 16'h3000;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b1000, "no freeze of pair 3 with the floor under the EQ exit level");
    mse_block[3] = 16'h0800;  // over the level of 0x0580
    mse[3] = 16'h0800;
    wait_blocks(hold_length() + 2);
    check(ctl.freeze == '0, "pair 3 locked in its freeze at a settled MSE under the EQ exit level");
    mse_block[3] = EqReset - 1'b1;
    wait_blocks(2);
    check(ctl.freeze == '0, "disarmed pair 3 frozen under the EQ exit level");
    mse_block[3] = EqReset;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b1000, "disarmed pair 3 not frozen at the EQ exit level");
    mse_block[3] = 16'h0800;
    wait_blocks(hold_length() + 1);
    check(ctl.freeze == '0, "pair 3 still frozen after its second hold");
    mse_lt[3] = 16'h0400;  // level 0x0B00 over the settled MSE, so the pair is armed again
    wait_blocks(1);
    mse_block[3] = 16'h0B01;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b1000, "armed pair 3 not frozen over its level");
    mse_block[3] = 16'h0800;
    wait_blocks(hold_length() + 1);
    check(ctl.freeze == '0, "pair 3 still frozen after its last hold");

    mse = '0;
    mse_lt = '0;
    mse_block = '0;
    cfg = saved;
    wait_blocks(1);
  endtask

  // THAW AND RE-ARM AT A NEW LEVEL
  // EQ exit 0x3000 over a floor of 0x1000. The pair loses its signal, then settles at 0x1300
  // with its block MSEs on both sides of the level of its held long-term MSE. It must thaw a
  // hold after its short-term MSE went under the EQ exit level and keep adapting while the
  // long-term MSE catches up, and it is armed again once that MSE has reached the short-term
  // MSE. The bench holds the long-term MSE while the pair is frozen, as the equalizer does.
  task automatic test_jump_thaw();
    localparam logic [15:0] EqExit = 16'h3000;
    localparam logic [15:0] Lost = 16'h5555;
    localparam logic [15:0] Settled = 16'h1300;
    localparam int CatchUpBlocks = 40;
    cfg_t saved = cfg;
    int hold;
    int thaw_blocks;
    logic [15:0] lt;
    cfg.mse_eq_threshold = EqExit;
    cfg.mse_jump_ratio = 4'hB;
    cfg.mse_jump_floor = 16'h1000;
    cfg.hold_blocks = 8'd8;
    cfg.freeze_limit = '0;
    hold = hold_length();
    mse_lt = {NUM_PAIRS{16'h0100}};
    mse = {NUM_PAIRS{16'h0100}};
    @(negedge clk);  // the level is registered
    mse_block = {NUM_PAIRS{16'h0100}};
    wait_blocks(hold + 1);
    check(ctl.freeze == '0, "thaw test: a pair frozen before the event");

    // two blocks without the partner
    mse_block[1] = Lost;
    mse[1] = 16'h5000;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b0010, "thaw test: pair 1 not frozen on the lost signal");
    wait_blocks(2);

    // settled at the new level, the block MSE alternating across the level 0x1000
    mse[1] = Settled;
    thaw_blocks = 0;
    for (int block = 0; block < hold + 2 + CatchUpBlocks; block++) begin
      mse_block[1] = block[0] ? 16'h0F00 : Settled;
      wait_blocks(1);
      if (ctl.freeze[1] && thaw_blocks == 0) begin
        check(block < hold, $sformatf(
              "thaw test: pair 1 still frozen %0d block starts after its MSE fell under the EQ exit level",
              block + 1));
      end else begin
        thaw_blocks++;
        check(!ctl.freeze[1], $sformatf(
              "thaw test: pair 1 frozen again %0d blocks after its thaw, block MSE 0x%04h, long-term 0x%04h",
              thaw_blocks, mse_block[1], mse_lt[1]));
        // the long-term MSE climbs towards the settled MSE while the pair adapts
        if (!ctl.freeze[1]) begin
          lt = mse_lt[1] + 16'h0070;
          mse_lt[1] = (lt < Settled) ? lt : Settled - 1'b1;
        end
      end
      check(ctl.freeze == (ctl.freeze & 4'b0010), "thaw test: another pair frozen");
    end
    check(thaw_blocks >= CatchUpBlocks, $sformatf(
          "thaw test: pair 1 free for only %0d blocks", thaw_blocks));

    // disarmed while the long-term MSE is under the short-term MSE: a block over the level but
    // under the EQ exit level does not freeze
    mse[1] = 16'h0F00;
    mse_lt[1] = 16'h0EFF;  // level 0x293D
    mse_block[1] = 16'h0F00;
    wait_blocks(1);
    mse_block[1] = 16'h2941;
    wait_blocks(2);
    check(ctl.freeze == '0, "thaw test: pair 1 frozen while its long-term MSE catches up");
    // caught up: armed again, and the same block MSE freezes it
    mse_block[1] = 16'h0F00;
    mse_lt[1] = 16'h0F00;  // level 0x2940
    wait_blocks(1);
    mse_block[1] = 16'h2941;
    repeat (3) @(negedge clk);
    check(ctl.freeze == 4'b0010, "thaw test: pair 1 not armed once its long-term MSE caught up");
    mse_block[1] = 16'h0F00;
    wait_blocks(hold + 1);
    check(ctl.freeze == '0, "thaw test: pair 1 still frozen after its last hold");

    mse = '0;
    mse_lt = '0;
    mse_block = '0;
    cfg = saved;
    wait_blocks(1);
  endtask

  // STOP WHILE JUMP-FROZEN
  // Pair 2 is frozen by a jump and pair 0 by a clip when the stop comes. IDLE shows no jump
  // freeze from its first cycle, the clip hold runs on, and the next training starts with no
  // jump freeze.
  task automatic test_stop_jump_frozen();
    cfg_t saved = cfg;
    int hold;
    cfg.mse_eq_threshold = 16'h0A00;
    cfg.mse_jump_ratio = 4'hB;
    cfg.mse_jump_floor = 16'h1000;
    cfg.hold_blocks = 8'd8;
    cfg.freeze_limit = '0;
    hold = hold_length();
    mse_lt = {NUM_PAIRS{16'h0200}};
    mse = {NUM_PAIRS{16'h0200}};
    @(negedge clk);  // the level is registered
    mse_block = {NUM_PAIRS{16'h0200}};
    wait_blocks(2);
    mse_block[2] = 16'h5555;
    mse[2] = 16'h5000;
    wait_blocks(2);
    mse_block[2] = 16'h0200;
    mse[2] = 16'h0200;
    clip[0] = 1'b1;
    @(negedge clk);
    clip[0] = 1'b0;
    wait_blocks(1);
    repeat (20) @(negedge clk);
    check(ctl.freeze == 4'b0101, $sformatf("stop while frozen: FREEZE %b before the stop", ctl.freeze));
    cmd.stop = 1'b1;
    @(negedge clk);
    cmd.stop = 1'b0;
    @(negedge clk);
    check(state == ST_IDLE, "stop while frozen: not IDLE two cycles after the stop");
    check(ctl.freeze == 4'b0001, $sformatf(
          "stop while frozen: FREEZE %b in the first cycle of IDLE", ctl.freeze));

    // a start eight cycles after the stop, as in the issue's case: AGC begins with no jump freeze
    cfg.role = ROLE_MASTER;
    repeat (5) @(negedge clk);
    cmd.start = 1'b1;
    @(negedge clk);
    cmd.start = 1'b0;
    repeat ((hold + 1) * 64) begin
      @(negedge clk);
      check(!ctl.freeze[2], $sformatf("stop while frozen: pair 2 frozen in %s", state.name()));
    end
    check(state inside {ST_AGC, ST_ECHO}, "stop while frozen: training not started");
    check(ctl.freeze == '0, "stop while frozen: the clip hold outlasted its hold");

    cmd.stop = 1'b1;
    @(negedge clk);
    cmd.stop = 1'b0;
    @(negedge clk);
    check(state == ST_IDLE, "stop while frozen: second stop");
    mse = '0;
    mse_lt = '0;
    mse_block = '0;
    cfg = saved;
  endtask

  // FREEZE HOLD
  // FREEZE.HOLD below the rate's minimum holds for the minimum, 6 blocks at 5G and 4 at 2.5G.
  localparam int HoldMin5g = 6;
  localparam int HoldMin2g5 = 4;

  // A clipped sample reaches the DC trim 297 cycles after its clip flag at 5G (356 at 2.5G, the
  // canceller sum's rx to r) and the AGC update three symbols later, as the converter and
  // canceller sum notes give them.
  localparam int ClipReach5g = 297 + 3;
  localparam int ClipReach2g5 = 356 + 6;

  function automatic int hold_length_at(rate_e rate);
    int minimum;
    minimum = (rate == RATE_5G) ? HoldMin5g : HoldMin2g5;
    return (int'(cfg.hold_blocks) < minimum) ? minimum : int'(cfg.hold_blocks);
  endfunction

  function automatic int hold_length();
    return hold_length_at(timebase.rate);
  endfunction

  // Clips in that one block of RESTORE: pair 0 10 cycles into it, pair 1 in the cycle before its
  // last and pair 2 in its last, pair 3 none. A clip loads the hold length of the rate in force
  // after its cycle, and a hold still running at the block end that changes the rate starts
  // again with the new rate's length. The freeze is followed inside the sequencer, a cycle ahead
  // of the control word, because RESTORE freezes every pair there.
  // The canceller sum reads the blocks from before the pipeline restart back on the new rate's
  // schedule, so a sample clipped anywhere in RESTORE can reach the AGC up to the new rate's
  // ClipReach after the change. Each freeze must therefore last that long past the change.
  localparam int RateClipPairs = 3;

  task automatic clip_across_rate_change();
    rate_e clip_rate;
    rate_e block_rate;
    bit    block_end;
    int    clip_cycle [RateClipPairs];
    bit    clipping   [RateClipPairs];
    bit    clipped    [RateClipPairs];
    bit    thawed     [RateClipPairs];
    int    hold       [RateClipPairs];
    int    length     [RateClipPairs];
    int    after      [RateClipPairs];  // frozen cycles at the new rate
    int    free_cycles;
    int    waited;
    check(state == ST_RESTORE && int'(timebase.cycle) < 10,
          "clip before the rate change not early in RESTORE");
    clip_rate = timebase.rate;
    clip_cycle = '{10, block_cycles() - 2, block_cycles() - 1};
    foreach (hold[pair]) begin
      clipped[pair] = 1'b0;
      thawed[pair]  = 1'b0;
      hold[pair]    = 0;
      length[pair]  = 0;
      after[pair]   = 0;
    end
    free_cycles = 0;
    waited = 0;
    while (free_cycles < 130 && waited < 3000) begin
      waited++;
      foreach (clip_cycle[pair]) begin
        clipping[pair] = (state == ST_RESTORE) && (int'(timebase.cycle) == clip_cycle[pair]);
        clip[pair] = clipping[pair];
      end
      block_rate = timebase.rate;
      block_end = int'(timebase.cycle) == block_cycles() - 1;
      @(negedge clk);
      clip = '0;

      foreach (hold[pair]) begin
        if (clipping[pair]) begin
          hold[pair] = hold_length_at(timebase.rate);
          clipped[pair] = 1'b1;
        end else if (block_end && hold[pair] != 0) begin
          hold[pair] = (timebase.rate != block_rate) ? hold_length_at(timebase.rate) :
              hold[pair] - 1;
        end
        check(u_dut.pair_freeze[pair] == (hold[pair] != 0), $sformatf(
              "pair %0d %s %0d cycles after a clip before a rate change, %0d block ends to go",
              pair, u_dut.pair_freeze[pair] ? "frozen" : "free", length[pair], hold[pair]));
        if (clipped[pair] && !thawed[pair]) begin
          if (u_dut.pair_freeze[pair]) begin
            length[pair]++;
            if (timebase.rate != clip_rate) after[pair]++;
          end else begin
            thawed[pair] = 1'b1;
          end
        end
      end
      check(!u_dut.pair_freeze[NUM_PAIRS-1], "a clip before a rate change froze another pair");
      if (clipped.and() && thawed.and() && hold.sum() == 0) free_cycles++;
    end

    foreach (length[pair]) begin
      $display("clip in RESTORE at %s, cycle %0d: pair %0d frozen %0d cycles, %0d of them at %s",
               clip_rate.name(), clip_cycle[pair], pair, length[pair], after[pair],
               timebase.rate.name());
      check(thawed[pair], $sformatf("pair %0d still frozen %0d cycles after the clips", pair,
                                    waited));
      check(timebase.rate != clip_rate &&
            after[pair] >= ((timebase.rate == RATE_5G) ? ClipReach5g : ClipReach2g5), $sformatf(
            "a freeze that ends %0d cycles after a change from %s lets the AGC take the clip of cycle %0d of RESTORE",
            after[pair], clip_rate.name(), clip_cycle[pair]));
    end
  endtask

  int hold_clips = 0;
  int shortest_freeze[2] = '{1 << 30, 1 << 30};  // cycles at 5G and 2.5G
  abt_rand_pkg::abt_rand hold_draws = new("hold");

  // One clip cycle on a pair, in the cycle before the last of a block (the shortest freeze) or
  // at a random phase. The freeze is followed cycle by cycle against the rule: frozen from the
  // cycle after the clip until hold_length() block ends have passed, and it must outlast the
  // time the clipped sample takes to reach the trim and the AGC.
  task automatic hold_clip(input int pair, input bit shortest);
    int last_cycle;
    int hold;
    int length;
    bit expected;
    last_cycle = (timebase.rate == RATE_5G) ? 63 : 127;
    if (shortest) begin
      do @(negedge clk); while (int'(timebase.cycle) != last_cycle - 1);
    end else begin
      repeat (1 + int'(hold_draws.range(last_cycle))) @(negedge clk);
    end
    clip[pair] = 1'b1;
    hold = hold_length();
    expected = 1'b1;
    length = 0;
    @(negedge clk);
    clip[pair] = 1'b0;
    while (expected || length < 3 * (last_cycle + 1)) begin
      check(ctl.freeze[pair] == expected, $sformatf(
            "pair %0d %s %0d cycles after a clip, FREEZE.HOLD %0d, %0d block ends to go",
            pair, ctl.freeze[pair] ? "frozen" : "free", length, cfg.hold_blocks, hold));
      check(ctl.freeze == (ctl.freeze & (4'b1 << pair)), "a clip froze another pair");
      if (expected) length++;
      expected = hold != 0;
      if (int'(timebase.cycle) == last_cycle && hold != 0) hold--;
      @(negedge clk);
    end
    if (length < shortest_freeze[timebase.rate]) shortest_freeze[timebase.rate] = length;
    check(length >= ((timebase.rate == RATE_5G) ? ClipReach5g : ClipReach2g5), $sformatf(
          "a freeze of %0d cycles at FREEZE.HOLD %0d lets the trim or the AGC take the clip",
          length, cfg.hold_blocks));
    hold_clips++;
  endtask

  // Every value below the minimum, the minimum and two above it, in DATA
  task automatic test_hold_minimum();
    logic [7:0] written;
    int minimum;
    written = cfg.hold_blocks;
    minimum = (timebase.rate == RATE_5G) ? HoldMin5g : HoldMin2g5;
    for (int value = 0; value <= minimum + 2; value++) begin
      cfg.hold_blocks = 8'(value);
      hold_clip(int'(hold_draws.range(NUM_PAIRS - 1)), 1'b1);
      hold_clip(int'(hold_draws.range(NUM_PAIRS - 1)), 1'b0);
    end
    check(state == ST_DATA, "hold clips left DATA");
    cfg.hold_blocks = written;
  endtask

  task automatic test_freeze_limit();
    int limits = irq_count[IRQ_FREEZE_LIMIT];
    clip[0] = 1'b1;
    wait_state(ST_RESTORE, cfg.freeze_limit + 3, "freeze limit");
    check(irq_count[IRQ_FREEZE_LIMIT] == limits + 1, "freeze-limit event");
    clip[0] = 1'b0;
    wait_state(ST_DATA, 40, "restore after a freeze limit");
    wait_blocks(cfg.restore_window + hold_length() + 1);
  endtask

  // Stop in the cycle after a block start plus phase, or at once for a
  // negative phase. IDLE follows two cycles after the command with TX silent,
  // a running capture or restore is aborted, and the snapshot is otherwise kept.
  task automatic test_stop(int phase, bit start_after, string what);
    seq_state_e state_before;
    bit         valid_before;
    bit         capturing;
    bit         restoring;
    int         aborts_before = aborts;
    int         load_aborts_before = load_aborts;
    bit         paths;
    int         fallbacks = irq_count[IRQ_FALLBACK];
    if (phase >= 0) begin
      wait_blocks(1);
      repeat (phase) @(negedge clk);
    end
    state_before = state;
    valid_before = snap_valid;
    capturing    = store_capturing;
    restoring    = store_restoring;
    paths        = ctl.restore_paths;
    cmd.stop     = 1'b1;
    @(negedge clk);
    cmd.stop  = 1'b0;
    cmd.start = start_after;
    check(state == state_before, $sformatf(
          "%s: left %s in the cycle after the stop", what, state_before.name()));
    @(negedge clk);
    cmd.start = 1'b0;
    check(state == ST_IDLE, $sformatf("%s: not IDLE two cycles after the stop", what));
    check(ctl.tx_silent && ctl.thp_disarm, $sformatf("%s: TX not silenced and disarmed", what));
    check(aborts == aborts_before + int'(capturing || restoring), $sformatf(
          "%s: %0d aborts", what, aborts - aborts_before));
    check(snap_valid == (valid_before && !capturing), $sformatf(
          "%s: snapshot valid %b", what, snap_valid));
    check(irq_count[IRQ_FALLBACK] == fallbacks, $sformatf("%s: fallback event", what));
    check(ctl.restore_abort == paths, $sformatf(
          "%s: restore_abort %0b with the restore paths %0b", what, ctl.restore_abort, paths));
    expect_stay(ST_IDLE, 2, what);
    check(load_aborts == load_aborts_before + int'(paths), $sformatf(
          "%s: %0d restore aborts on the control word", what, load_aborts - load_aborts_before));
  endtask

  // A stop in the last cycle of AGC wins over the move to ECHO
  task automatic test_stop_at_state_end();
    cfg.role = ROLE_MASTER;
    pulse("start");
    wait_state(ST_AGC, 2, "start");
    wait_blocks(cfg.agc_blocks - 1);
    wait_block_last();
    test_stop(-1, 1'b1, "stop in the last cycle of AGC, start after it");
  endtask

  task automatic test_stop_in_restore();
    pulse("retrain");
    wait_state(ST_RESTORE, 2, "retrain");
    wait_blocks(6);
    repeat (30) @(negedge clk);
    check(store_restoring, "restore not running in its seventh block");
    test_stop(-1, 1'b0, "stop in RESTORE during the load");
  endtask

  // A stop one cycle before the pass puts the abort in the cycle of the pass. The store has
  // merged every word and passes, but the sequencer drops the block-end decision of that cycle
  // and enters IDLE without DATA or its event.
  task automatic test_stop_before_pass();
    int done = irq_count[IRQ_RESTORE_DONE];
    int datas = irq_count[IRQ_DATA_UP];
    int stop_cycle;
    pulse("retrain");
    wait_state(ST_RESTORE, 2, "retrain");
    while (!(store_restoring && store_timer == 1)) @(negedge clk);
    stop_cycle = cycles;
    test_stop(-1, 1'b0, "stop one cycle before the pass");
    check(pass_cycle == stop_cycle + 1, $sformatf(
          "the pass came %0d cycles after the stop command, 1 expected", pass_cycle - stop_cycle));
    check(irq_count[IRQ_RESTORE_DONE] == done && irq_count[IRQ_DATA_UP] == datas,
          "restore done or DATA after a stop one cycle before the pass");
  endtask

  task automatic test_stop_in_capture();
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    wait_blocks(10);
    test_stop(13, 1'b0, "stop during a capture");
  endtask

  // Retrain requests in every phase of a restore at 5G, the last one in its
  // last cycle, change nothing. DATA follows 14 + 6 blocks after the request.
  task automatic test_retrain_in_restore();
    int restores_before = restores;
    int fallbacks = irq_count[IRQ_FALLBACK];
    int done = irq_count[IRQ_RESTORE_DONE];
    wait_blocks(1);
    pulse("pcs");
    wait_state(ST_RESTORE, 2, "retrain for a restore");
    repeat (100) @(negedge clk);
    pulse("retrain");
    wait_blocks(6);
    repeat (30) @(negedge clk);
    pulse("pcs");
    wait_blocks(8);
    pulse("retrain");
    wait_blocks(4);
    wait_block_last();
    check(state == ST_RESTORE, "RESTORE left before its 20th block");
    cmd.retrain = 1'b1;
    pcs_retrain = 1'b1;
    @(negedge clk);
    cmd.retrain = 1'b0;
    pcs_retrain = 1'b0;
    check(state == ST_DATA, "DATA not entered after 20 blocks of RESTORE");
    check(restores == restores_before + 1, "retrain in RESTORE started another restore");
    expect_stay(ST_DATA, 2, "retrain in the last cycle of RESTORE");
    check(irq_count[IRQ_RESTORE_DONE] == done + 1, "restore-done event");
    check(irq_count[IRQ_FALLBACK] == fallbacks, "retrain in RESTORE fell back");
    wait_blocks(cfg.restore_window + 1);
  endtask

  // A reset pulse shorter than a cycle, between two clock edges, in IDLE. The
  // sequencer restarts from block 0 and trains again.
  task automatic test_short_reset();
    monitor_ctl = 1'b0;
    wait_blocks(1);
    repeat (20) @(negedge clk);
    #0.1ns rst_n = 1'b0;
    #0.9ns rst_n = 1'b1;
    @(negedge clk);
    check(state == ST_IDLE && ctl.tx_silent, "state after a short reset");
    check(timebase.cycle == 0 && timebase.epoch == 0 && timebase.blk_start,
          "time base not restarted by a short reset");
    last_state  = ST_IDLE;
    entry_epoch = 0;
    @(negedge clk);
    monitor_ctl   = 1'b1;
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
  endtask

  // Fresh DATA with every pair healthy, no command and no periodic capture
  task automatic test_no_request();
    int captures_before = captures;
    check(!cfg.capture_auto, "periodic capture left on");
    expect_stay(ST_DATA, 4, "healthy DATA without a request");
    check(captures == captures_before, "capture started without a request");
  endtask

  task automatic capture_now();
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    @(negedge clk);
    while (store_capturing) @(negedge clk);
  endtask

  // A training started after a capture leaves no snapshot to restore, so a retrain request
  // before the first capture of the new training falls back without entering RESTORE.
  task automatic test_retrain_in_new_training();
    int restores_before = restores;
    int restore_entries = 0;
    int fallbacks = irq_count[IRQ_FALLBACK];
    check(!snap_valid, "snapshot of the earlier training valid in the new one");
    pulse("retrain");
    repeat (2 * block_cycles() + 2) begin
      @(negedge clk);
      if (state == ST_RESTORE) restore_entries++;
    end
    check(state == ST_LISTEN, "retrain without a snapshot of this training did not fall back");
    check(restore_entries == 0 && restores == restores_before,
          "RESTORE entered without a snapshot of this training");
    check(irq_count[IRQ_FALLBACK] == fallbacks + 1, "fallback event");
  endtask

  task automatic test_ignored_commands();
    pulse("start");
    expect_stay(ST_DATA, 2, "start in DATA");
    pulse("proceed");
    expect_stay(ST_DATA, 2, "proceed in DATA");
  endtask

  // MAIN

  initial begin
    cfg = '0;
    for (int gear = 0; gear < NUM_GEARS; gear++) begin
      cfg.gear[gear].shift0      = 5'(2 + gear);
      cfg.gear[gear].shift1      = 5'(8 + gear);
      cfg.gear[gear].shift_track = 5'(14 + gear);
      cfg.gear[gear].dur0        = 8'd1;
      cfg.gear[gear].dur1        = (gear == GEAR_TKP) ? 8'd0 : 8'd1;
    end
    cfg.gear[GEAR_AGC].shift_track = 5'd0;  // no coarser step than 2^0
    cfg.echo_parts       = 4'd8;
    cfg.limit_blocks     = 16'd300;
    cfg.agc_blocks       = 8'd4;
    cfg.mse_eq_threshold = 16'd1000;
    cfg.mse_jump_ratio   = 4'hA;
    cfg.mse_jump_floor   = 16'd400;
    cfg.capture_margin   = 16'd300;
    cfg.restore_margin   = 16'd100;
    cfg.restore_window   = 16'd6;
    cfg.hold_blocks      = 8'd3;
    cfg.freeze_limit     = 16'd9;  // above the longest hold of test_hold_minimum
    cmd                  = '0;
    clip                 = '0;
    mse                  = '0;
    mse_lt               = '0;
    mse_block            = '0;
    mse_ref              = {NUM_PAIRS{16'd200}};
    freq_lock            = 1'b0;
    thp_armed            = 1'b0;
    thp_precoding        = 1'b0;
    rx_precode           = 1'b0;
    pcs_retrain          = 1'b0;
    snap_busy            = 1'b0;
    snap_valid           = 1'b0;
    snap_done            = 1'b0;
    snap_pass            = 1'b0;
    snap_refuse          = 1'b0;

    repeat (5) @(negedge clk);
    check(state == ST_IDLE && ctl.tx_silent, "transmitter silent in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check(state == ST_IDLE && ctl.tx_silent, "reset state");
    monitor_ctl = 1'b1;

    // Slave at 2.5G
    test_slave_training();
    test_hold_minimum();
    test_capture();
    test_restore(RATE_2G5);
    test_capture_boundary();
    test_check_failure();

    // Back to DATA after the fallback, then a rate change to 5G
    freq_lock = 1'b1;
    pulse("proceed");
    wait_state(ST_AGC, 2, "proceed after fallback");
    test_stop(5, 1'b1, "stop in AGC, start after it");
    thp_precoding = 1'b0;
    train(ROLE_SLAVE, RATE_2G5);
    capture_now();
    test_stop_before_pass();
    thp_precoding = 1'b0;
    train(ROLE_SLAVE, RATE_2G5);
    capture_now();
    test_mode_change(1'b0, 1'b1);
    test_stop(7, 1'b0, "stop in LISTEN after a mode change");
    thp_precoding = 1'b0;
    train(ROLE_SLAVE, RATE_2G5);
    test_mode_change(1'b1);
    test_timeout();

    // Master at 5G
    test_stop(17, 1'b0, "stop in LISTEN");
    thp_precoding = 1'b0;
    cfg.rate = RATE_5G;
    test_stop_at_state_end();
    train(ROLE_MASTER, RATE_5G);
    test_hold_minimum();
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    @(negedge clk);
    while (store_capturing) @(negedge clk);
    test_restore(RATE_5G);
    test_capture_boundary();
    test_retrain_in_restore();
    test_ignored_commands();
    test_stop(20, 1'b0, "stop in DATA");
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
    test_retrain_in_new_training();
    test_stop(3, 1'b0, "stop in LISTEN after a retrain without a snapshot");
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
    capture_now();
    test_stop_in_restore();
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
    capture_now();
    test_stop_before_pass();
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
    capture_now();
    test_refuse();
    freq_lock = 1'b1;
    pulse("proceed");
    wait_state(ST_AGC, 2, "proceed after refusal");
    test_stop(63, 1'b0, "stop in AGC");
    thp_precoding = 1'b0;
    train(ROLE_MASTER, RATE_5G);
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    @(negedge clk);
    while (store_capturing) @(negedge clk);
    test_retrain_during_check();

    // Slave at 5G
    test_stop(0, 1'b0, "stop in LISTEN at a block start");
    thp_precoding = 1'b0;
    train(ROLE_SLAVE, RATE_5G);
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    @(negedge clk);
    while (store_capturing) @(negedge clk);
    test_restore(RATE_5G);
    test_mse_jump();
    test_jump_thaw();
    test_stop_jump_frozen();
    thp_precoding = 1'b0;
    train(ROLE_SLAVE, RATE_5G);
    pulse("capture");
    while (!snap_capture) @(negedge clk);
    @(negedge clk);
    while (store_capturing) @(negedge clk);
    test_freeze_limit();
    test_stop_in_capture();
    test_short_reset();
    test_no_request();
    capture_now();
    test_mode_change(1'b0, 1'b1);

    repeat (10) @(negedge clk);
    $display("%0d captures, %0d restores, %0d aborts", captures, restores, aborts);
    $display("%0d cycles of the AGC average", agc_averages);
    check(agc_averages > 0, "no AGC average seen");
    $display("%0d clips against the freeze hold, shortest freeze %0d cycles at 5G and %0d at 2.5G",
             hold_clips, shortest_freeze[RATE_5G], shortest_freeze[RATE_2G5]);
    check(hold_clips == 2 * (HoldMin5g + HoldMin2g5 + 6), "hold clips missing");
    $display("precode leads at 5G %0d in time and %0d one symbol late, at 2.5G %0d and %0d",
             lead_cases[0][0], lead_cases[0][1], lead_cases[1][0], lead_cases[1][1]);
    check(lead_cases[0][0] > 0 && lead_cases[0][1] > 0 && lead_cases[1][0] > 0
          && lead_cases[1][1] > 0, "precode lead cases missing");
    $display("%0d errors", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

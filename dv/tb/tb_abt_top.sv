// Top-level testbench of abt_top, one test per run chosen by +TEST=.

// Each file list builds the bench with one test package, whose run task
// dispatches on the test name.
`ifndef ABT_TOP_TESTS
`define ABT_TOP_TESTS abt_top_tests_pkg
`endif

module tb_abt_top;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  // CLOCKS
  realtime clk_period;
  realtime pclk_period;
  logic    clk = 1'b0;
  logic    pclk = 1'b0;

  initial begin
    clk_period  = 2.5;
    pclk_period = arg_real("pclk_ns", 9.7);
    fork
      forever #(clk_period / 2.0) clk = ~clk;
      begin
        #(0.31 * pclk_period);
        forever #(pclk_period / 2.0) pclk = ~pclk;
      end
    join_none
  end

  abt_apb_if apb_if (.pclk(pclk));
  abt_line_if line_if (.clk(clk));

  // DESIGN
  abt_top dut (
      .clk_i           (clk),
      .rst_ni          (line_if.rst_n),
      .pclk_i          (pclk),
      .presetn_i       (apb_if.presetn),
      .paddr_i         (apb_if.paddr),
      .psel_i          (apb_if.psel),
      .penable_i       (apb_if.penable),
      .pwrite_i        (apb_if.pwrite),
      .pwdata_i        (apb_if.pwdata),
      .pstrb_i         (apb_if.pstrb),
      .pprot_i         (apb_if.pprot),
      .prdata_o        (apb_if.prdata),
      .pready_o        (apb_if.pready),
      .pslverr_o       (apb_if.pslverr),
      .irq_o           (line_if.irq),
      .adc_data_i      (line_if.adc_data),
      .dac_data_o      (line_if.dac_data),
      .conv_strobe_o   (line_if.conv_strobe),
      .phase_code_o    (line_if.phase_code),
      .pcs_tx_level_i  (line_if.tx_level),
      .pcs_tx_precode_i(line_if.tx_precode),
      .pcs_tx_strobe_o (line_if.tx_strobe),
      .pcs_rx_soft_o   (line_if.rx_soft),
      .pcs_rx_code_o   (line_if.rx_code),
      .pcs_rx_strobe_o (line_if.rx_strobe),
      .pcs_rx_valid_o  (line_if.rx_valid),
      .pcs_rx_precode_i(line_if.rx_precode),
      .pcs_retrain_i   (line_if.retrain),
      .link_state_o    (line_if.link_state)
  );

`ifndef ABT_GATE_LEVEL
  // The cancelled signal, for the cancellation figure, and the AGC and freeze at the
  // converter, for the tests of the held gain and the freeze hold.
  assign line_if.cancelled = dut.cancelled;
  assign line_if.cancelled_valid = dut.cancelled_valid;
  assign line_if.agc_gain = dut.u_conv.agc_gain_o;
  assign line_if.agc_average = dut.u_conv.agc_average_i;
  assign line_if.conv_freeze = dut.u_conv.ctl_i.freeze;
  assign line_if.conv_clip = dut.u_conv.clip_o;
  assign line_if.eq = dut.eq_sample;
  assign line_if.eq_valid = dut.eq_sample_valid;
  assign line_if.block_start = dut.timebase.blk_start;
`else
  // The flat netlist keeps no such net, so only the reset and register tests run on it.
  assign line_if.cancelled = 'x;
  assign line_if.cancelled_valid = 1'b0;
  assign line_if.agc_gain = 'x;
  assign line_if.agc_average = 1'b0;
  assign line_if.conv_freeze = '0;
  assign line_if.conv_clip = '0;
  assign line_if.eq = 'x;
  assign line_if.eq_valid = 1'b0;
  assign line_if.block_start = 1'bx;
`endif

`ifndef ABT_GATE_LEVEL
  // EQ EXIT
  // The MSE of every pair when EQ ends, read from the equalizer because a
  // fallback restarts the averages before a register read could reach them.
  seq_state_e last_state;

  always @(posedge clk) begin
    last_state <= seq_state_e'(line_if.link_state);
    if (last_state == ST_EQ && line_if.link_state != ST_EQ) begin
      string text;
      text = "MSE at the end of EQ, short/long term in dB:";
      for (int p = 0; p < NUM_PAIRS; p++) begin
        text = {text, $sformatf(" %0.1f/%0.1f",
                                10.0 * $log10((real'(dut.mse[p]) + 0.5) / 65536.0),
                                10.0 * $log10((real'(dut.mse_lt[p]) + 0.5) / 65536.0))};
      end
      $display("%0.1f ns: %s", $realtime, text);
    end
  end

  // LISTEN EXIT
  // The short-term MSE of every pair as a slave leaves LISTEN, and whether its taps were kept.
  logic [NUM_PAIRS-1:0] listen_restart;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_listen_log
    assign listen_restart[p] = dut.u_rxeq.g_pair[p].init_pair;
  end

  always @(posedge clk) begin
    if (dut.u_rxeq.listen_kept) begin
      string text;
      text = "MSE at the end of LISTEN in dB, taps kept or restarted:";
      for (int p = 0; p < NUM_PAIRS; p++) begin
        text = {text, $sformatf(" %0.1f %s",
                                10.0 * $log10((real'(dut.mse[p]) + 0.5) / 65536.0),
                                listen_restart[p] ? "restarted" : "kept")};
      end
      $display("%0.1f ns: %s", $realtime, text);
    end
  end

  // LOCK DETECTOR
  // Every restart of a pair that follows its own decisions, and the last window of each pair at
  // the end of EQ.
  real lock_corr_last[NUM_PAIRS];

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_lock_log
    always @(posedge clk) begin
      if (dut.u_rxeq.lock_corr_valid[p]) begin
        lock_corr_last[p] = real'(dut.u_rxeq.lock_corr[p]) / 16.0;
      end
      if (dut.u_rxeq.restart[p]) begin
        $display("%0.1f ns: EQ: pair %0d restarted, correlation %0.2f levels, MSE %0.1f dB",
                 $realtime, p, real'(dut.u_rxeq.lock_corr[p]) / 16.0, 10.0 * $log10
                 ((real'(dut.mse[p]) + 0.5) / 65536.0));
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (dut.u_rxeq.invert[p]) begin
        $display(
            "%0.1f ns: EQ: pair %0d settled with inverted decisions, FFE negated, MSE %0.1f dB",
            $realtime, p, 10.0 * $log10((real'(dut.mse[p]) + 0.5) / 65536.0));
      end
    end
    if (last_state == ST_EQ && line_if.link_state != ST_EQ) begin
      $display(
          "%0.1f ns: lock detector at the end of EQ, correlation in levels (restart under 4.50): %0.2f %0.2f %0.2f %0.2f",
          $realtime, lock_corr_last[0], lock_corr_last[1], lock_corr_last[2], lock_corr_last[3]);
    end
  end

  // FREEZE MONITOR
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_freeze_log
    always @(posedge clk) begin
      if (freeze_monitor.on && line_if.link_state == ST_DATA) begin
        real ratio;
        if (dut.u_seq.pair_freeze[p]) freeze_monitor.frozen[p]++;
        ratio = real'(dut.mse_block[p]) / real'(dut.u_seq.u_freeze.g_pair[p].level_q);
        if (ratio > freeze_monitor.ratio_max[p]) begin
          freeze_monitor.ratio_max[p] = ratio;
          freeze_monitor.block_at_max[p] = dut.mse_block[p];
          freeze_monitor.level_at_max[p] = dut.u_seq.u_freeze.g_pair[p].level_q;
          freeze_monitor.lt_at_max[p] = dut.mse_lt[p];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (freeze_monitor.on && line_if.link_state == ST_DATA) begin
      freeze_monitor.cycles++;
      if (dut.u_seq.block_last) begin
        freeze_monitor.block_ends++;
        if (dut.u_seq.capture_healthy) freeze_monitor.healthy_ends++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          int rise;
          rise = int'(dut.mse[p]) - int'(dut.mse_lt[p]);
          if (rise > freeze_monitor.rise_max[p]) freeze_monitor.rise_max[p] = rise;
          if (rise > int'(dut.cfg.capture_margin)) freeze_monitor.rise_over[p]++;
          freeze_monitor.rise_sum[p] += real'(rise);
          freeze_monitor.rise_square_sum[p] += real'(rise) ** 2;
        end
      end
    end
  end

  // REFILL MONITOR
  // The RAM copy follows every coefficient write. A word that the update writes in cycle 5 of
  // a slot was read by the filter bank in cycle 4, so the copy's old word is the one this sweep
  // read, which is checked against coef_rd.
  coef_word_t    refill_ram    [NUM_SLOTS];
  coef_word_t    refill_image  [NUM_SLOTS];
  coef_word_t    refill_rd_q;
  int unsigned   refill_slots_written;
  longint        refill_tx_first_at;
  int            refill_tx_block;
  logic          refill_restoring;
  logic          refill_keep;

  always @(posedge clk) begin
    if (!refill_on) begin
      refill_slots_written = 0;
      refill_restoring = 1'b0;
      refill_keep = 1'b0;
    end else begin
      if (dut.tx_spec[0].valid && dut.tx_spec[0].first) begin
        refill_tx_first_at = clk_count;
        refill_tx_block = refill_block_of(dut.tx_spec[0].tag.epoch, dut.timebase.epoch);
      end
      if (dut.coef_wr_valid) begin
        if (refill_slots_written >= NUM_SLOTS && refill_rd_q != refill_ram[dut.coef_wr_slot]) begin
          refill_read_mismatches++;
        end
        // a sweep is kept once every slot of the copy has been written
        if (dut.coef_wr_slot == '0) begin
          refill_sweep_t sweep;
          refill_keep = refill_slots_written >= NUM_SLOTS;
          sweep.start = refill_tx_first_at;
          sweep.block = refill_tx_block;
          if (refill_keep) refill_sweeps.push_back(sweep);
        end
        refill_image[dut.coef_wr_slot] = refill_ram[dut.coef_wr_slot];
        refill_ram[dut.coef_wr_slot] = dut.coef_wr;
        refill_slots_written++;
        if (refill_keep && dut.coef_wr_slot == SLOT_W'(NUM_SLOTS - 1)) begin
          foreach (refill_image[slot]) refill_reads.push_back(refill_image[slot]);
        end
      end
      refill_rd_q = dut.coef_rd;

      // estimate and residual of each receive block
      if (dut.u_ecsum.sample_q && dut.u_ecsum.sample_idx_q == '0) begin
        refill_block_t block;
        block.block = refill_block_of(dut.u_ecsum.sample_epoch_q, dut.timebase.epoch);
        block.estimate = dut.u_ecsum.est_ok;
        block.first_r = -1;
        block.power = 0.0;
        block.samples = 0;
        refill_blocks.push_back(block);
      end
      if (dut.u_ecsum.r_valid_q && refill_blocks.size() != 0) begin
        if (dut.u_ecsum.r_first_q) refill_blocks[$].first_r = clk_count;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          refill_blocks[$].power += (real'(signed'(dut.cancelled[p])) / 16.0) ** 2 / NUM_PAIRS;
        end
        refill_blocks[$].samples++;
      end

      // first points of each block on the canceller path
      if (dut.out_spec[0].valid && dut.out_spec[0].first) begin
        refill_out_at[refill_block_of(dut.out_spec[0].tag.epoch, dut.timebase.epoch)] = clk_count;
      end
      if (dut.echo_est[0].valid && dut.echo_est[0].first && dut.echo_est[0].tag.kind == XF_OUT_IFFT)
      begin
        refill_estimate_at[refill_block_of(dut.echo_est[0].tag.epoch, dut.timebase.epoch)] =
            clk_count;
      end
      if (dut.err_spec[0].valid && dut.err_spec[0].first) begin
        refill_error_at[refill_block_of(dut.err_spec[0].tag.epoch, dut.timebase.epoch)] = clk_count;
      end

      // block means of pair 0
      if (dut.u_rxeq.g_pair[0].u_mse.square_valid_q) begin
        if (dut.u_rxeq.g_pair[0].u_mse.count_q == '0) refill_mean_starts.push_back(clk_count);
        if (dut.u_rxeq.g_pair[0].u_mse.count_q == '1) refill_mean_ends.push_back(clk_count);
      end

      // RESTORE entry, pass and DATA entry
      if (refill_restore_at < 0 && dut.ctl.state == ST_RESTORE) refill_restore_at = clk_count;
      if (dut.snap_pass) begin
        refill_pass_at = clk_count;
        refill_pass_block = int'(dut.timebase.epoch);
        refill_restoring = 1'b1;
      end
      if (refill_restoring && refill_paths_low_at < 0 && !dut.ctl.restore_paths) begin
        refill_paths_low_at = clk_count;
      end
      if (refill_restoring && dut.ctl.state == ST_DATA) begin
        refill_restoring = 1'b0;
        refill_data_at = clk_count;
        refill_final = refill_ram;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          refill_data_mse[p] = dut.mse[p];
          refill_data_block_mse[p] = dut.mse_block[p];
        end
      end
    end
  end

  // FILTER BANK SATURATION
  // The output rounding of each pair is taken again from the sum registers and the shift of
  // abt_fbank_out, and the word that the bank writes is checked against it in the next cycle,
  // so the count follows the clip that the RTL makes. The first blocks of ECHO and TIMING are
  // printed, because their shift has no earlier sums to go by.
  localparam int SaturationTraceBlocks = 6;
  localparam longint OutLimit = longint'(abt_xform_pkg::OUT_SPEC_LIMIT);

  function automatic longint fbank_doubled(longint sum, int shift);
    return (sum * 2) >>> shift;
  endfunction

  function automatic bit fbank_clips(longint doubled);
    return doubled > 2 * OutLimit || doubled < -2 * OutLimit - 1;
  endfunction

  function automatic longint fbank_word(longint doubled);
    if (doubled > 2 * OutLimit) return OutLimit;
    if (doubled < -2 * OutLimit - 1) return -OutLimit;
    return (doubled + 1) >>> 1;
  endfunction

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_fbank_saturation
    logic       start_q = 1'b0;
    logic       expect_q = 1'b0;
    longint     expect_re;
    longint     expect_im;
    bit         block_open = 1'b0;
    seq_state_e block_state;
    seq_state_e previous_state = ST_IDLE;
    int         block_shift;
    bit         block_level_valid;
    real        block_level;
    int         block_saturated;
    longint     block_peak;
    longint     block_cycle;
    int         state_block = -1;  // blocks of its state before this one
    int         traced = 0;
    string      last_line;

    function automatic string block_line();
      return $sformatf(
          "filter bank pair %0d, %s block %0d: shift %0d, level %s, peak %0.3f of the limit, %0d saturated slots",
          p, block_state.name(), state_block, block_shift,
          block_level_valid ? $sformatf("%0.2f", block_level) : "unset",
          real'(block_peak) / real'(2 * OutLimit), block_saturated);
    endfunction

    function automatic void close_block();
      string line;
      line = block_line();
      fbank_saturation.blocks[block_state][p]++;
      if (block_saturated != 0) fbank_saturation.saturated_blocks[block_state][p]++;
      if (block_state == ST_DATA) begin
        real peak;
        peak = real'(block_peak) / real'(2 * OutLimit);
        if (peak > fbank_saturation.data_peak[p]) begin
          fbank_saturation.data_peak[p] = peak;
          fbank_saturation.data_peak_block[p] = state_block;
        end
        if (block_saturated != 0) begin
          saturated_block_t saturated;
          saturated.pair = p;
          saturated.data_block = state_block;
          saturated.slots = block_saturated;
          saturated.cycle = block_cycle;
          fbank_data_events.push_back(saturated);
        end
      end
      if (traced > 0) begin
        $display("%0.1f ns: %s", $realtime, line);
        traced--;
      end else if (block_saturated != 0 && fbank_saturation.lines < SATURATION_LOG_LINES) begin
        $display("%0.1f ns: %s", $realtime, line);
        fbank_saturation.lines++;
      end
      previous_state = block_state;
      last_line = line;
      block_open = 1'b0;
    endfunction

    // A reset clears the output word at once, so the slot before it is not compared, and the
    // block that it cuts ends there.
    always @(posedge clk) begin
      longint doubled_re;
      longint doubled_im;

      if (dut.u_fbank.rst_ni !== 1'b1) begin
        if (block_open) close_block();
        expect_q <= 1'b0;
        start_q  <= 1'b0;
      end else begin
        if (expect_q && (longint'($signed(dut.u_fbank.g_out[p].u_out.data_o.re)) != expect_re ||
                         longint'($signed(dut.u_fbank.g_out[p].u_out.data_o.im)) != expect_im)) begin
          fbank_saturation.mismatches++;
        end
        expect_q <= 1'b0;

        if (dut.u_fbank.g_out[p].u_out.slot_i && dut.u_fbank.g_out[p].u_out.data_ok_q) begin
          // block end and start
          if (start_q || !block_open) begin
            if (block_open) close_block();
            block_open = 1'b1;
            block_state = dut.ctl.state;
            state_block = (block_state == previous_state) ? state_block + 1 : 0;
            if (state_block == 0 && block_state inside {ST_ECHO, ST_TIMING}) begin
              if (last_line.len() != 0) $display("%0.1f ns: %s", $realtime, last_line);
              traced = SaturationTraceBlocks;
            end
            block_level_valid = dut.u_fbank.g_out[p].u_out.level_valid_q;
            block_level = real'(dut.u_fbank.g_out[p].u_out.level_q) / 128.0;
            block_saturated = 0;
            block_peak = 0;
            block_cycle = clk_count;
          end

          // this slot
          block_shift = int'(dut.u_fbank.g_out[p].u_out.shift_q);
          doubled_re = fbank_doubled(longint'(dut.u_fbank.g_out[p].u_out.sum_re_q), block_shift);
          doubled_im = fbank_doubled(longint'(dut.u_fbank.g_out[p].u_out.sum_im_q), block_shift);
          fbank_saturation.slots[block_state][p]++;
          if (fbank_clips(doubled_re) || fbank_clips(doubled_im)) begin
            fbank_saturation.saturated[block_state][p]++;
            block_saturated++;
          end
          if (doubled_re > block_peak) block_peak = doubled_re;
          if (-doubled_re > block_peak) block_peak = -doubled_re;
          if (doubled_im > block_peak) block_peak = doubled_im;
          if (-doubled_im > block_peak) block_peak = -doubled_im;
          expect_q  <= 1'b1;
          expect_re <= fbank_word(doubled_re);
          expect_im <= fbank_word(doubled_im);
        end
        start_q <= dut.u_fbank.g_out[p].u_out.start_i;
      end
    end
  end

  // TWO-STATE START
  // An asynchronous clear acts on its level, so a flop behind a synchronized reset that is low
  // holds zero. A two-state random start can still leave such a reset low with its flops at
  // one, and no falling edge ever reaches them. The synchronized reset of the clk_i domain and
  // both of the APB side get at time zero the falling edge that a start from X gives, before
  // any clock edge.
  initial begin
    force dut.rst_n = 1'b1;
    force dut.u_regs.apb_rst_n = 1'b1;
    force dut.u_regs.core_rst_apb_n = 1'b1;
    #0.5;
    release dut.rst_n;
    release dut.u_regs.apb_rst_n;
    release dut.u_regs.core_rst_apb_n;
  end
`endif

  // APB RESET
  apb_quiet_in_reset :
  assert property (@(posedge pclk) !apb_if.presetn |-> !apb_if.pready)
  else abt_tb_pkg::fail("pready_o high while presetn_i is low");

  // WATCHDOG
  longint unsigned clk_count;

  always @(posedge clk) begin
    clk_count <= clk_count + 1;
    if (clk_count == watchdog_limit) begin
      fail($sformatf("watchdog: test still running after %0d clk_i cycles", watchdog_limit));
      finish_test();
    end
  end

  // TEST
  abt_env env;
  string  test_name;

  initial begin
    clk_count = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_smoke";
`ifdef ABT_GATE_LEVEL
    if (!(test_name inside {"x_init", "reg_smoke", "reset_apb", "reset_clk"})) begin
      fail({"test ", test_name, " reads internal nets and does not run on the netlist"});
      finish_test();
    end
`endif

    // outputs before the first reset, known only when the design starts in two states
    line_if.rst_n  = 1'b1;
    apb_if.presetn = 1'b1;
    #1;
    start_outputs_known = !$isunknown(
        {
          line_if.link_state,
          line_if.conv_strobe,
          line_if.tx_strobe,
          line_if.rx_strobe,
          apb_if.pready
        }
    );
    env = new(apb_if, line_if, clk_period, pclk_period);
    $display("test %s, pclk_i period %0.2f ns", test_name, pclk_period);
    `ABT_TOP_TESTS::run(env, test_name);
    finish_test();
  end

  function automatic void finish_test();
`ifndef ABT_GATE_LEVEL
    fbank_saturation_report();
    if (fbank_saturation.mismatches != 0) begin
      fail($sformatf("%0d filter bank output words differ from the rounding of their sums",
                     fbank_saturation.mismatches));
    end
`endif
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
      $display("TEST FAILED");
    end
    $finish;
  endfunction

endmodule

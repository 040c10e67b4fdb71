// Link sequencer: training phases, gear shifting, freeze, capture and fast retrain.
`include "abt_assert.svh"

module abt_seq
  import abt_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  cfg_t                                  cfg_i,
    input  cmd_t                                  cmd_i,
    input  logic       [NUM_PAIRS-1:0]            clip_i,
    input  logic       [NUM_PAIRS-1:0][MSE_W-1:0] mse_i,
    input  logic       [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt_i,
    input  logic       [NUM_PAIRS-1:0][MSE_W-1:0] mse_block_i,
    input  logic                                  eq_start_done_i,
    input  logic                                  freq_lock_i,
    input  logic                                  thp_armed_i,
    input  logic                                  thp_precoding_i,
    input  logic                                  pcs_rx_precode_i,
    input  logic                                  pcs_rx_strobe_i,
    input  logic                                  pcs_retrain_i,
    input  logic                                  snap_busy_i,
    input  logic                                  snap_valid_i,
    input  logic                                  snap_done_i,
    input  logic                                  snap_swept_i,
    input  logic                                  snap_pass_i,
    input  logic                                  snap_refuse_i,
    input  logic       [NUM_PAIRS-1:0][MSE_W-1:0] snap_mse_ref_i,
    output logic                                  snap_capture_o,
    output logic                                  snap_restore_o,
    output logic                                  snap_abort_o,
    output timebase_t                             timebase_o,
    output ctl_t                                  ctl_o,
    output logic                                  agc_average_o,
    output logic       [  NUM_IRQ-1:0]            irq_event_o,
    output seq_state_e                            link_state_o
);

  // Blocks between a restore pass and DATA, the fewest that outlast the first restored symbol's
  // way to the PCS (372 cycles after the pass at 5G, 501 at 2.5G).
  localparam int unsigned RefillBlocks5g = 6;
  localparam int unsigned RefillBlocks2g5 = 4;
  // A restore that has not reached DATA after this many blocks is abandoned.
  // The snapshot store always answers well before, so only a broken transform
  // or update path can trigger it.
  localparam int unsigned RestoreLimitBlocks = 64;
  // Blocks without a constraint launch or FFE borrow ahead of a capture boundary. The last
  // forward job on the constraint FFT path then leaves it before the second capture stream
  // of the boundary block's sweep needs it, so the store runs both streams from the start.
  localparam int unsigned CaptureLead5g = 5;
  localparam int unsigned CaptureLead2g5 = 2;
  localparam int unsigned HoldW = 3;
  localparam int unsigned CountW = 16;
  localparam int unsigned LeadW = $clog2(PRECODE_LEAD + 1);

  typedef struct packed {
    rate_e      rate;
    role_e      role;
    logic [3:0] echo_parts;
  } modes_t;

  // TIME BASE
  timebase_t                  timebase;
  logic                       block_last;
  logic                       rate_load;
  rate_e                      rate_next;
  logic                       rate_change;

  // STATE
  seq_state_e                 state_q;
  seq_state_e                 state_d;
  modes_t                     modes_q;
  modes_t                     modes_d;
  modes_t                     modes_cfg;
  logic       [   CountW-1:0] state_blocks_q;
  logic       [   CountW-1:0] state_blocks_d;
  logic       [   CountW-1:0] blocks_done;
  logic                       state_change;

  // LATCHED EVENTS
  logic                       start_q;
  logic                       stop_q;  // cycle after a stop command, state goes to IDLE
  logic                       proceed_q;
  logic                       retrain_q;
  logic                       capture_cmd_q;
  logic                       capture_auto_q;
  logic                       pass_q;
  logic                       refuse_q;
  logic                       armed_seen_q;
  logic                       precoding_seen_q;
  logic                       rx_marker_q;
  logic                       rx_precode_q;  // pcs_rx_precode_i, registered on entry
  logic                       rx_window_q;  // the cycle of rx_precode_q had a strobe in EXCHANGE
  logic                       rx_announce;
  logic                       start_seen;
  logic                       stop_now;
  logic                       proceed_seen;
  logic                       retrain_seen;
  logic                       retrain_now;  // request in this cycle
  logic                       stopping;
  logic                       pass_seen;
  logic                       refuse_seen;
  logic       [    LeadW-1:0] rx_lead_q;
  logic                       rx_lead_done;
  logic                       committed;

  // CAPTURE, RESTORE AND CHECK
  logic                       capturing_q;
  logic                       capture_swept_q;  // every capture sweep has passed
  logic                       capture_start;
  logic                       capture_arm_q;  // capture boundary, start not yet issued
  logic                       capture_cancel;
  logic                       capture_healthy;
  logic                       capture_lead_q;  // constraint launches held for a capture
  logic                       capture_lead_d;
  logic       [    HoldW-1:0] lead_blocks_q;  // held blocks completed, saturating
  logic       [    HoldW-1:0] lead_length;
  logic                       lead_done;
  logic                       auto_soon;
  logic       [   CountW-1:0] period_blocks_q;
  logic                       refill_active_q;
  logic       [          3:0] refill_blocks_q;
  logic       [          3:0] refill_last;
  logic                       skip_load_q;
  logic                       mode_refuse_q;  // RESTORE entered with changed modes
  logic                       restore_running;
  logic                       restore_load;  // restore streams own their transform paths
  logic                       load_abort;  // RESTORE left with the load unfinished
  logic                       check_pending_q;
  logic       [   CountW-1:0] check_blocks_q;
  logic                       check_pass;
  logic                       eq_converged;  // both MSE averages of every pair under the threshold
  logic                       from_restore_q;
  logic                       abort;
  logic                       restore_start;

  // FREEZE
  logic       [NUM_PAIRS-1:0] pair_freeze;
  logic                       freeze_limit_hit;

  // DECISIONS AT THE BLOCK END
  logic                       fallback;
  logic                       timeout;
  logic                       refused;
  logic                       check_fail;
  logic                       restore_skip;
  logic                       mode_refuse;
  logic                       go_data;
  logic                       freq_lock_q;

  ctl_t                       ctl_q;
  logic                       agc_average_q;
  logic                       agc_average_d;
  ctl_t                       ctl_d;
  logic                       capturing_next;
  logic                       reconverge;
  logic                       unused_inputs;
  logic       [  NUM_IRQ-1:0] irq_q;
  logic       [  NUM_IRQ-1:0] irq_d;
  logic                       snap_capture_q;
  logic                       snap_restore_q;
  logic                       snap_abort_q;

  // TIME BASE

  assign rate_load = state_change && ((state_d == ST_LISTEN) || (state_d == ST_AGC));
  assign rate_next = modes_d.rate;
  assign rate_change = rate_next != modes_q.rate;

  abt_seq_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rate_load_i (rate_load),
      .rate_i      (rate_next),
      .block_last_o(block_last),
      .timebase_o  (timebase)
  );

  // MODES

  always_comb begin
    modes_cfg.rate = cfg_i.rate;
    modes_cfg.role = cfg_i.role;
    if (cfg_i.echo_parts == '0) begin
      modes_cfg.echo_parts = 4'd1;
    end else if (cfg_i.echo_parts > 4'(NUM_ECHO_PARTS)) begin
      modes_cfg.echo_parts = 4'(NUM_ECHO_PARTS);
    end else begin
      modes_cfg.echo_parts = cfg_i.echo_parts;
    end
  end

  // EVENT LATCHES

  assign start_seen   = start_q || cmd_i.start;
  assign proceed_seen = proceed_q || cmd_i.proceed;
  assign retrain_now  = cmd_i.retrain || pcs_retrain_i || freeze_limit_hit;
  assign retrain_seen = retrain_q || retrain_now;
  assign pass_seen    = pass_q || snap_pass_i;
  assign refuse_seen  = refuse_q || snap_refuse_i;
  assign committed    = armed_seen_q && !thp_armed_i;
  assign rx_lead_done = rx_marker_q && (rx_lead_q == '0);
  assign rx_announce  = rx_precode_q && rx_window_q;

  // A stop takes two cycles, so that the snapshot store has dropped its
  // restore streams before the state leaves RESTORE. Both cycles clear the
  // latches, which drops a start given before IDLE is reached.
  assign stop_now = cmd_i.stop && (state_q != ST_IDLE) && !stop_q;
  assign stopping = stop_now || stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q   <= 1'b0;
      stop_q    <= 1'b0;
      proceed_q <= 1'b0;
      retrain_q <= 1'b0;
      pass_q    <= 1'b0;
      refuse_q  <= 1'b0;
    end else if (stopping) begin
      start_q   <= 1'b0;
      stop_q    <= stop_now;
      proceed_q <= 1'b0;
      retrain_q <= 1'b0;
      pass_q    <= 1'b0;
      refuse_q  <= 1'b0;
    end else if (block_last) begin
      start_q   <= 1'b0;
      stop_q    <= 1'b0;
      proceed_q <= proceed_seen && !state_change && (state_q == ST_LISTEN);
      retrain_q <= 1'b0;
      pass_q    <= pass_seen && !state_change && (state_q == ST_RESTORE);
      refuse_q  <= 1'b0;
    end else begin
      start_q   <= start_seen;
      stop_q    <= 1'b0;
      proceed_q <= proceed_seen;
      retrain_q <= retrain_seen;
      pass_q    <= pass_seen;
      refuse_q  <= refuse_seen;
    end
  end

  // RX announcement, taken a cycle late with the strobe and state of its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_precode_q <= 1'b0;
      rx_window_q  <= 1'b0;
    end else begin
      rx_precode_q <= pcs_rx_precode_i;
      rx_window_q  <= pcs_rx_strobe_i && (state_q == ST_EXCHANGE);
    end
  end

  // Precode markers. The RX announcement leads the partner's first precoded
  // symbol by PRECODE_LEAD symbols, so DATA waits until that symbol is due.
  // Only the first announcement on an RX strobe in EXCHANGE is taken, as in
  // the equalizer, so that both switch on the same one. The lead counts the
  // symbols after the announcing cycle, the one that takes it included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_seen_q     <= 1'b0;
      precoding_seen_q <= 1'b0;
      rx_marker_q      <= 1'b0;
      rx_lead_q        <= '0;
    end else if (ctl_q.thp_disarm) begin
      armed_seen_q     <= 1'b0;
      precoding_seen_q <= 1'b0;
      rx_marker_q      <= 1'b0;
      rx_lead_q        <= '0;
    end else begin
      if (thp_armed_i) begin
        armed_seen_q <= 1'b1;
      end
      if (thp_precoding_i) begin
        precoding_seen_q <= 1'b1;
      end
      if (rx_announce && !rx_marker_q) begin
        rx_marker_q <= 1'b1;
        rx_lead_q   <= LeadW'(PRECODE_LEAD) - LeadW'(timebase.sym_en);
      end else if (rx_marker_q && timebase.sym_en && (rx_lead_q != '0)) begin
        rx_lead_q <= rx_lead_q - 1'b1;
      end
    end
  end

  // FREEZE

  abt_seq_freeze u_freeze (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_last_i  (block_last),
      .enable_i      (state_q != ST_IDLE),
      .jump_enable_i ((state_q == ST_DATA) && !stop_q),
      .limit_enable_i(state_q == ST_DATA),
      .clip_i        (clip_i),
      .mse_i         (mse_i),
      .mse_lt_i      (mse_lt_i),
      .mse_block_i   (mse_block_i),
      .eq_threshold_i(cfg_i.mse_eq_threshold),
      .jump_ratio_i  (cfg_i.mse_jump_ratio),
      .jump_floor_i  (cfg_i.mse_jump_floor),
      .hold_blocks_i (cfg_i.hold_blocks),
      .rate_i        (rate_next),
      .rate_change_i (rate_change),
      .freeze_limit_i(cfg_i.freeze_limit),
      .freeze_o      (pair_freeze),
      .limit_hit_o   (freeze_limit_hit)
  );

  // HEALTH AND MSE CHECKS

  // EQ waits for the long-term MSE as well, so that a pair cannot leave on a
  // short dip of its 128-symbol MSE.
  always_comb begin
    capture_healthy = (pair_freeze == '0) && !capturing_q && !snap_busy_i && !check_pending_q;
    check_pass = 1'b1;
    eq_converged = 1'b1;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if ((mse_i[pair] >= cfg_i.mse_eq_threshold) || (mse_lt_i[pair] >= cfg_i.mse_eq_threshold)) begin
        eq_converged = 1'b0;
      end
      if ({1'b0, mse_i[pair]} > ({1'b0, mse_lt_i[pair]} + {1'b0, cfg_i.capture_margin})) begin
        capture_healthy = 1'b0;
      end
      if ({1'b0, mse_i[pair]} > ({1'b0, snap_mse_ref_i[pair]} + {1'b0, cfg_i.restore_margin})) begin
        check_pass = 1'b0;
      end
    end
  end

  // STATE TRANSITIONS

  function automatic logic schedule_done(logic [7:0] dur0, logic [7:0] dur1,
                                         logic [CountW-1:0] blocks);
    logic [CountW-1:0] length;
    length = CountW'({1'b0, dur0} + {1'b0, dur1}) << 4;
    return blocks >= length;
  endfunction

  function automatic logic limited(seq_state_e state);
    return (state == ST_AGC) || (state == ST_ECHO) || (state == ST_NEXT) ||
        (state == ST_TIMING) || (state == ST_EQ) || (state == ST_EXCHANGE);
  endfunction

  assign blocks_done = (state_blocks_q == '1) ? state_blocks_q : state_blocks_q + 1'b1;

  always_comb begin
    logic normal_exit;
    logic modes_differ;

    state_d       = state_q;
    modes_d       = modes_q;
    normal_exit   = 1'b0;
    fallback      = 1'b0;
    timeout       = 1'b0;
    refused       = 1'b0;
    check_fail    = 1'b0;
    restore_skip  = 1'b0;
    mode_refuse   = 1'b0;
    restore_start = 1'b0;
    abort         = 1'b0;
    capture_start = 1'b0;
    modes_differ  = modes_cfg != modes_q;

    if (block_last && !stopping) begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_seen) begin
            state_d = (cfg_i.role == ROLE_SLAVE) ? ST_LISTEN : ST_AGC;
            modes_d = modes_cfg;
          end
        end

        ST_LISTEN: begin
          if (proceed_seen && ((modes_q.role == ROLE_MASTER) || freq_lock_i)) begin
            state_d = ST_AGC;
          end
        end

        ST_AGC: begin
          normal_exit = blocks_done >= CountW'(cfg_i.agc_blocks);
          if (normal_exit) begin
            state_d = ST_ECHO;
          end
        end

        ST_ECHO: begin
          normal_exit =
              schedule_done(cfg_i.gear[GEAR_ECHO].dur0, cfg_i.gear[GEAR_ECHO].dur1, blocks_done);
          if (normal_exit) begin
            state_d = ST_NEXT;
          end
        end

        ST_NEXT: begin
          normal_exit =
              schedule_done(cfg_i.gear[GEAR_NEXT].dur0, cfg_i.gear[GEAR_NEXT].dur1, blocks_done);
          if (normal_exit) begin
            state_d = (modes_q.role == ROLE_MASTER) ? ST_SILENT : ST_TIMING;
          end
        end

        ST_SILENT: begin
          if (proceed_seen) begin
            state_d = ST_TIMING;
          end
        end

        ST_TIMING: begin
          normal_exit = (blocks_done >= CountW'(cfg_i.agc_blocks)) &&
              schedule_done(cfg_i.gear[GEAR_TKP].dur0, cfg_i.gear[GEAR_TKP].dur1, blocks_done) &&
              ((modes_q.role == ROLE_MASTER) || freq_lock_i);
          if (normal_exit) begin
            state_d = ST_EQ;
          end
        end

        ST_EQ: begin
          // the equalizer start has given its last load, and every MSE is under the threshold
          normal_exit = (eq_start_done_i || cfg_i.lms_only) && eq_converged;
          if (normal_exit) begin
            state_d = ST_EXCHANGE;
          end
        end

        ST_EXCHANGE: begin
          normal_exit = committed && precoding_seen_q && rx_lead_done;
          if (normal_exit) begin
            state_d = ST_DATA;
          end
        end

        ST_DATA: begin
          if (check_pending_q && !check_pass &&
              (check_blocks_q + 1'b1 >= cfg_i.restore_window)) begin
            check_fail = 1'b1;
            fallback   = 1'b1;
          end else if (retrain_seen) begin
            if (check_pending_q) begin
              fallback = 1'b1;
            end else if (modes_differ) begin
              state_d     = ST_RESTORE;
              mode_refuse = 1'b1;
              abort       = capturing_q;
            end else if (capturing_q) begin
              state_d      = ST_RESTORE;
              restore_skip = 1'b1;
            end else if (snap_valid_i) begin
              state_d       = ST_RESTORE;
              restore_start = 1'b1;
            end else begin
              fallback = 1'b1;
            end
          end else if ((capture_cmd_q || capture_auto_q) && capture_healthy && lead_done) begin
            capture_start = 1'b1;
          end
        end

        ST_RESTORE: begin
          if (mode_refuse_q || (refuse_seen && !refill_active_q)) begin
            refused  = 1'b1;
            fallback = 1'b1;
          end else if (refill_active_q && (refill_blocks_q == refill_last)) begin
            state_d = ST_DATA;
          end
          normal_exit = refill_active_q || pass_seen;
        end

        default: begin
          state_d = ST_IDLE;
        end
      endcase

      if (!fallback && !normal_exit && limited(
              state_q
          ) && (cfg_i.limit_blocks != '0) && (blocks_done >= cfg_i.limit_blocks)) begin
        timeout  = 1'b1;
        fallback = 1'b1;
      end

      if (!fallback && (state_q == ST_RESTORE) && (blocks_done >= CountW'(RestoreLimitBlocks))) begin
        timeout  = 1'b1;
        fallback = 1'b1;
      end

      if (fallback) begin
        state_d = ST_LISTEN;
        modes_d = modes_cfg;
        abort   = capturing_q || restore_running;
      end
    end

    // The stop aborts a running capture or restore in its first cycle and
    // enters IDLE in the next, with the modes kept.
    if (stop_now) begin
      abort = (capturing_q && !capture_arm_q) || restore_running;
    end
    if (stop_q) begin
      state_d = ST_IDLE;
    end
  end

  assign state_change = state_d != state_q;
  assign go_data = state_change && (state_d == ST_DATA);
  assign state_blocks_d = state_change ? '0 : (block_last ? blocks_done : state_blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      modes_q        <= '{rate: RATE_5G, role: ROLE_MASTER, echo_parts: 4'(NUM_ECHO_PARTS)};
      state_blocks_q <= '0;
    end else begin
      state_q        <= state_d;
      modes_q        <= modes_d;
      state_blocks_q <= state_blocks_d;
    end
  end

  // CAPTURE

  // A capture command waits for a healthy boundary. A periodic capture that
  // meets an unhealthy boundary is dropped until the next period.
  // The loops freeze in the boundary cycle, but the store is started one cycle
  // later, so that a retrain request or a stop in the boundary cycle still
  // cancels the capture and leaves the old snapshot valid.
  assign capture_cancel = capture_arm_q && (retrain_now || stopping);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_cmd_q   <= 1'b0;
      capture_auto_q  <= 1'b0;
      period_blocks_q <= '0;
      capturing_q     <= 1'b0;
      capture_swept_q <= 1'b0;
      capture_arm_q   <= 1'b0;
    end else begin
      capture_arm_q <= capture_start;

      if (state_change || capture_start) begin
        capture_cmd_q  <= 1'b0;
        capture_auto_q <= 1'b0;
      end else begin
        if (cmd_i.capture && (state_q == ST_DATA) && !capturing_q) begin
          capture_cmd_q <= 1'b1;
        end
        if (block_last && (state_q == ST_DATA)) begin
          capture_auto_q <= cfg_i.capture_auto && (cfg_i.capture_period != '0) &&
              (period_blocks_q + 1'b1 >= cfg_i.capture_period);
        end
      end

      if ((state_q != ST_DATA) || !cfg_i.capture_auto) begin
        period_blocks_q <= '0;
      end else if (block_last) begin
        period_blocks_q <= (period_blocks_q + 1'b1 >= cfg_i.capture_period) ? '0 :
            period_blocks_q + 1'b1;
      end

      if (capture_start) begin
        capturing_q <= 1'b1;
      end else if (snap_done_i || abort || capture_cancel) begin
        capturing_q <= 1'b0;
      end
      capture_swept_q <= capturing_next && !capture_start && (capture_swept_q || snap_swept_i);
    end
  end

  // CAPTURE LEAD
  // Launches stop for the lead before a capture boundary. A periodic capture starts its lead so
  // that the boundary stays on the period, and a command starts its lead when it is taken and
  // then waits for a healthy block end. The hold stays on through the boundary block.
  assign lead_length = (modes_q.rate == RATE_5G) ? HoldW'(CaptureLead5g) : HoldW'(CaptureLead2g5);
  assign lead_done = capture_lead_q && (({1'b0, lead_blocks_q} + 1'b1) >= {1'b0, lead_length});
  // The periodic request is taken at the block end after the one that completes the period.
  assign auto_soon = cfg_i.capture_auto && (cfg_i.capture_period != '0) &&
      ((period_blocks_q + CountW'(lead_length)) >= cfg_i.capture_period);

  always_comb begin
    capture_lead_d = capture_lead_q;
    if (stopping || (state_d != ST_DATA)) begin
      capture_lead_d = 1'b0;
    end else if (block_last) begin
      capture_lead_d = capture_start || (!capturing_q && (capture_cmd_q || auto_soon ||
                                                          (cmd_i.capture && (state_q == ST_DATA))));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_lead_q <= 1'b0;
      lead_blocks_q  <= '0;
    end else begin
      capture_lead_q <= capture_lead_d;
      if (!capture_lead_d) begin
        lead_blocks_q <= '0;
      end else if (block_last && capture_lead_q && (lead_blocks_q != '1)) begin
        lead_blocks_q <= lead_blocks_q + 1'b1;
      end
    end
  end

  // RESTORE AND POST-RESTORE CHECK

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_active_q <= 1'b0;
      refill_blocks_q <= '0;
      skip_load_q     <= 1'b0;
      mode_refuse_q   <= 1'b0;
      check_pending_q <= 1'b0;
      check_blocks_q  <= '0;
      from_restore_q  <= 1'b0;
    end else begin
      if (state_change) begin
        refill_active_q <= restore_skip;
        refill_blocks_q <= '0;
        skip_load_q     <= restore_skip;
        mode_refuse_q   <= mode_refuse;
      end else if (block_last && (state_q == ST_RESTORE)) begin
        if (refill_active_q) begin
          refill_blocks_q <= refill_blocks_q + 1'b1;
        end else if (pass_seen && !refuse_seen) begin
          refill_active_q <= 1'b1;
        end
      end

      if (state_change) begin
        check_pending_q <= go_data && (state_q == ST_RESTORE);
        check_blocks_q  <= '0;
        from_restore_q  <= go_data && (state_q == ST_RESTORE);
      end else if (block_last && check_pending_q) begin
        if (check_pass) begin
          check_pending_q <= 1'b0;
        end else begin
          check_blocks_q <= check_blocks_q + 1'b1;
        end
      end
    end
  end

  // A restore without verify and load, or one refused for its modes, runs no store job.
  assign restore_running = (state_q == ST_RESTORE) && !skip_load_q && !mode_refuse_q;
  assign refill_last = (timebase.rate == RATE_5G) ? 4'(RefillBlocks5g - 1) : 4'(RefillBlocks2g5 - 1);

  // CONTROL WORD

  // The restore streams hold the output and error transform paths only until the load has
  // passed. The refill blocks need those paths, or the first DATA blocks leave uncancelled.
  assign restore_load = (state_d == ST_RESTORE) &&
      (state_change ? restore_start : (restore_running && !refill_active_q &&
                                       !(block_last && pass_seen)));

  // A stop or fallback that leaves RESTORE before the pass hands the paths back in the middle
  // of the load, so the transform unit and the update must drop the restore jobs still in
  // flight, which would otherwise meet the output and error blocks.
  assign load_abort = ctl_q.restore_paths && (state_d != ST_RESTORE);

  assign capturing_next = (capturing_q || capture_start) && !snap_done_i && !abort &&
      !capture_cancel;
  assign reconverge = state_change ? (state_q == ST_RESTORE) : from_restore_q;

  abt_seq_ctl #(
      .BlockW(CountW)
  ) u_ctl (
      .state_i      (state_d),
      .entry_i      (state_change),
      .rate_i       (modes_d.rate),
      .role_i       (modes_d.role),
      .echo_parts_i (modes_d.echo_parts),
      .blocks_i     (state_blocks_d),
      .reconverge_i (reconverge),
      .loading_i    (restore_load),
      .load_abort_i (load_abort),
      .frozen_i     ((capturing_next && !capture_swept_q && !snap_swept_i) || stop_now),
      .con_hold_i   (capture_lead_d),
      .pair_freeze_i(pair_freeze),
      .gear_i       (cfg_i.gear),
      .agc_blocks_i (cfg_i.agc_blocks),
      .ctl_o        (ctl_d),
      .agc_average_o(agc_average_d)
  );

  // INTERRUPT EVENTS

  always_comb begin
    irq_d                      = '0;
    irq_d[IRQ_DATA_UP]         = go_data;
    irq_d[IRQ_TIMEOUT]         = timeout;
    irq_d[IRQ_FALLBACK]        = fallback;
    irq_d[IRQ_RESTORE_DONE]    = go_data && (state_q == ST_RESTORE);
    irq_d[IRQ_RESTORE_REFUSED] = refused;
    irq_d[IRQ_CAPTURE_DONE]    = snap_done_i && capturing_q;
    irq_d[IRQ_FREEZE_LIMIT]    = freeze_limit_hit;
    irq_d[IRQ_FREQ_LOCK]       = freq_lock_i && !freq_lock_q;
    irq_d[IRQ_MSE_CHECK_FAIL]  = check_fail;
  end

  // OUTPUT REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q           <= '0;
      ctl_q.tx_silent <= 1'b1;
      agc_average_q   <= 1'b0;
      irq_q           <= '0;
      freq_lock_q     <= 1'b0;
      snap_capture_q  <= 1'b0;
      snap_restore_q  <= 1'b0;
      snap_abort_q    <= 1'b0;
    end else begin
      ctl_q          <= ctl_d;
      agc_average_q  <= agc_average_d;
      irq_q          <= irq_d;
      freq_lock_q    <= freq_lock_i;
      snap_capture_q <= capture_arm_q && !capture_cancel;
      snap_restore_q <= restore_start;
      snap_abort_q   <= abort;
    end
  end

  // Fields read by other units only
  assign unused_inputs = ^{cfg_i.agc_target, cfg_i.phase_code, cfg_i.ted_target, cfg_i.lock_threshold,
                           cfg_i.deskew_delay, cfg_i.rx_invert, cmd_i.thp_commit};

  assign timebase_o = timebase;
  assign ctl_o = ctl_q;
  assign agc_average_o = agc_average_q;
  assign irq_event_o = irq_q;
  assign link_state_o = state_q;
  assign snap_capture_o = snap_capture_q;
  assign snap_restore_o = snap_restore_q;
  assign snap_abort_o = snap_abort_q;

  // ASSERTIONS

  `ABT_ASSERT_KNOWN(state_known, state_q)
  `ABT_ASSERT_KNOWN(ctl_known, ctl_q)
  `ABT_ASSERT_ONEHOT0(snap_request_onehot, {snap_capture_q, snap_restore_q, snap_abort_q})
  `ABT_ASSERT(state_changes_at_start, $stable(state_q)
              || timebase.blk_start || (state_q == ST_IDLE))
  `ABT_ASSERT_NEXT(stop_enters_idle, stop_q, state_q == ST_IDLE)
  `ABT_ASSERT_NEXT(stop_one_cycle, stop_q, !stop_q)
  `ABT_ASSERT(ctl_state_matches, ctl_q.state == state_q)
  `ABT_ASSERT_IMPLY(eq_exit_converged, (state_q == ST_EQ) && (state_d == ST_EXCHANGE), eq_converged)
  `ABT_ASSERT_IMPLY(eq_exit_started, (state_q == ST_EQ) && (state_d == ST_EXCHANGE),
                    eq_start_done_i || cfg_i.lms_only)
  `ABT_ASSERT_IMPLY(capture_arm_at_start, capture_arm_q, (state_q == ST_DATA) && timebase.blk_start)
  `ABT_ASSERT_IMPLY(capture_after_start, snap_capture_q,
                    (state_q == ST_DATA) && (timebase.cycle == CYCLE_W'(1)))
  `ABT_ASSERT_IMPLY(mode_refuse_no_store_job, mode_refuse_q, !snap_restore_q)
  `ABT_ASSERT_IMPLY(restore_on_entry, snap_restore_q, (state_q == ST_RESTORE) && timebase.blk_start)
  `ABT_ASSERT_IMPLY(silent_states_silent,
                    (state_q == ST_IDLE) || (state_q == ST_LISTEN) || (state_q == ST_SILENT),
                    ctl_q.tx_silent)
  // The store joins both capture streams at once when it sees con_hold, so a capture must
  // follow a full lead.
  `ABT_ASSERT_IMPLY(capture_after_lead, snap_capture_q,
                    ctl_q.con_hold && (lead_blocks_q >= lead_length))
  `ABT_ASSERT_IMPLY(
      frozen_while_capturing, capturing_q && !capture_swept_q,
      !(ctl_q.echo_adapt || ctl_q.next_adapt || ctl_q.ffe_adapt || ctl_q.dfe_adapt || ctl_q.agc_adapt || ctl_q.dc_adapt))
  `ABT_ASSERT_IMPLY(master_timing_off, ctl_q.role == ROLE_MASTER, ctl_q.tim_mode == TIM_OFF)
  `ABT_ASSERT(rate_follows_modes, timebase.rate == ctl_q.rate)
  `ABT_ASSERT_IMPLY(rate_change_loads, rate_change, rate_load && block_last)
  `ABT_ASSERT_IMPLY(restore_abort_outside_restore, ctl_q.restore_abort,
                    (ctl_q.state != ST_RESTORE) && !ctl_q.restore_paths)
  `ABT_COVER(cover_restore_skip, restore_skip)
  `ABT_COVER(cover_stop_in_restore, stop_now && (state_q == ST_RESTORE))
  `ABT_COVER(cover_capture_cancelled,
             block_last && retrain_seen && capture_cmd_q && (state_q == ST_DATA))
  `ABT_COVER(cover_capture_cancelled_at_boundary, capture_cancel && retrain_now)
  `ABT_COVER(cover_mode_refuse, mode_refuse)

endmodule

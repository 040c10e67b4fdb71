// Normalized LMS update and gradient constraint of the canceller coefficients.
`include "abt_assert.svh"

module abt_update
  import abt_pkg::*;
  import abt_canc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  timebase_t                        timebase_i,
    input  ctl_t                             ctl_i,
    input  snap_job_t                        snap_job_i,
    input  xf_stream_t [      NUM_PAIRS-1:0] tx_spec_i,
    input  xf_stream_t [      NUM_PAIRS-1:0] err_spec_i,
    input  sweep_t                           sweep_i,
    input  coef_word_t                       coef_rd_i,
    input  fdl_word_t                        fdl_rd_i,
    input  fdl_exp_t                         fdl_exp_i,
    output logic                             coef_wr_valid_o,
    output logic       [         SLOT_W-1:0] coef_wr_slot_o,
    output coef_word_t                       coef_wr_o,
    output xf_stream_t                       con_o,
    input  xf_stream_t                       con_i,
    output xf_stream_t                       cap_o,
    output xf_stream_t                       cap_fft_o,
    input  xf_stream_t [NUM_RES_STREAMS-1:0] res_i,
    input  ffe_taps_t                        ffe_taps_i,
    output xf_stream_t                       ffe_o
);

  // FORMATS
  localparam int unsigned Delay5g = UPDATE_DELAY_5G;  // blocks
  localparam int unsigned Delay2g5 = UPDATE_DELAY_2G5;
  localparam int unsigned Lanes = NUM_GRAD_LANES;
  localparam int unsigned LanesPerPair = GRAD_LANES_PER_PAIR;
  localparam int unsigned LaneW = $clog2(NUM_LANES);
  localparam int unsigned DeltaW = COEF_W + 1;
  localparam int unsigned InFlight = 8;  // launch records, indexed by epoch
  localparam int unsigned InFlightW = $clog2(InFlight);

  // SWEEP STAGES (cycle after the TX spectrum slot arrives)
  localparam int unsigned StageGrad = 1;
  localparam int unsigned StageMergeRead = 2;
  localparam int unsigned StageWrite = StageGrad + COEF_LAG;
  localparam int unsigned StageRestore = StageWrite - 1;

  typedef logic signed [XF_EXP_W-1:0] exp_t;

  typedef struct packed {
    logic                   valid;
    logic [PAIR_W-1:0]      pair;
    logic [PART_W-1:0]      part;
    logic [TAG_EPOCH_W-1:0] epoch;
  } flight_t;

  typedef struct packed {
    logic                 valid;
    logic [PAIR_W-1:0]    pair;
    logic [PART_W-1:0]    part;
    logic [InFlightW-1:0] entry;
    exp_t                 exp;
  } merge_t;

  function automatic logic [LaneW-1:0] lane_of(logic [PAIR_W-1:0] pair, logic [PART_W-1:0] part);
    return LaneW'(pair) * LaneW'(NUM_PARTS) + LaneW'(part);
  endfunction

  function automatic logic [PAIR_W-1:0] pair_of(logic [LaneW-1:0] lane);
    pair_of = '0;
    for (int pair = 1; pair < NUM_PAIRS; pair++) begin
      if (lane >= LaneW'(pair * NUM_PARTS)) begin
        pair_of = PAIR_W'(pair);
      end
    end
  endfunction

  function automatic logic [PART_W-1:0] part_of(logic [LaneW-1:0] lane);
    return PART_W'(lane - lane_of(pair_of(lane), '0));
  endfunction

  // SLOT CONTROL
  // Stage 0 is formed here from tx_spec_i by the filter bank's rule, and the later stages are
  // the filter bank's registers, so both units see the same slots without a path through it.
  sweep_stage_t                slot_in;
  sweep_stage_t [StageWrite:1] stage_q;
  logic                        tx_synced_q;
  logic                        tx_live;

  `ABT_STATIC_ASSERT(StageWrite <= SWEEP_STAGES, "update stages past the bank's sweep")

  assign tx_live = tx_spec_i[0].valid && (tx_synced_q || tx_spec_i[0].first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_synced_q <= 1'b0;
    end else if (tx_spec_i[0].valid && tx_spec_i[0].first) begin
      tx_synced_q <= 1'b1;
    end
  end

  assign slot_in = '{
          valid: tx_live,
          first: tx_live && tx_spec_i[0].first,
          last: tx_live && tx_spec_i[0].last,
          slot: tx_spec_i[0].idx,
          epoch: tx_spec_i[0].tag.epoch
      };
  assign stage_q = sweep_i[StageWrite:1];

  // RESTART AND CLEAR
  // After reset and after a pipeline restart the next sweep writes zeros to every word.
  logic clear_pending_q;
  logic restart_now;

  assign restart_now = slot_in.first && (clear_pending_q || ctl_i.pipe_restart);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= 1'b1;
    end else if (slot_in.first) begin
      clear_pending_q <= 1'b0;
    end else if (ctl_i.pipe_restart) begin
      clear_pending_q <= 1'b1;
    end
  end

  // FFE PHASE QUADRANTS
  logic                                   borrow;
  logic [NUM_PAIRS-1:0][NUM_SLOTS:0][1:0] quad;
  logic [NUM_PAIRS-1:0]                   quad_valid;

  abt_update_rot #(
      .LAUNCH_CYCLE(StageWrite + 1)
  ) u_rot (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctl_i        (ctl_i),
      .sweep_first_i(slot_in.first),
      .sweep_epoch_i(slot_in.epoch),
      .restart_i    (restart_now),
      .capture_i    (snap_job_i.capture || ctl_i.con_hold),
      .ffe_taps_i   (ffe_taps_i),
      .borrow_o     (borrow),
      .ffe_o        (ffe_o),
      .con_i        (con_i),
      .quad_o       (quad),
      .quad_valid_o (quad_valid)
  );

  // NORMALIZED ERROR
  serr_cplx_t [  NUM_PAIRS-1:0]               serr;
  logic                                       serr_started;
  logic       [TAG_EPOCH_W-1:0]               serr_epoch;
  logic       [  NUM_PAIRS-1:0][XF_EXP_W-1:0] serr_exp;

  abt_update_norm u_norm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tx_spec_i     (tx_spec_i),
      .err_spec_i    (err_spec_i),
      .restart_i     (restart_now),
      .rotate_i      (ctl_i.err_src == ERR_SLICER),
      .quad_i        (quad),
      .quad_valid_i  (quad_valid),
      .serr_o        (serr),
      .serr_started_o(serr_started),
      .serr_epoch_o  (serr_epoch),
      .serr_exp_o    (serr_exp)
  );

  // PARTITION STATE FOR THE BLOCK
  logic [NUM_LANES-1:0] active;
  logic [NUM_LANES-1:0] adapting;

  always_comb begin
    active = active_lanes(ctl_i.rate, ctl_i.echo_parts);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        adapting[pair*NUM_PARTS+part] = active[pair*NUM_PARTS+part] && !ctl_i.freeze[pair] &&
            (part_is_echo(part) ? ctl_i.echo_adapt : ctl_i.next_adapt);
      end
    end
  end

  // IN-FLIGHT CONSTRAINTS
  merge_t                  armed_q;
  merge_t                  merge_q;
  logic                    accept;
  logic                    writing_q;
  logic                    merge_take;
  flight_t                 expected;
  flight_t [ InFlight-1:0] flight_q;
  logic    [NUM_LANES-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int entry = 0; entry < InFlight; entry++) begin
      if (flight_q[entry].valid) begin
        in_flight[lane_of(flight_q[entry].pair, flight_q[entry].part)] = 1'b1;
      end
    end
  end

  // CONSTRAINT ROUND ROBIN
  // The candidate for the next block is searched during the current one. A candidate that is
  // no longer eligible when its block starts is skipped, and the search resumes from it.
  logic [     LaneW-1:0] candidate_q;
  logic                  candidate_valid_q;
  logic [     LaneW-1:0] search_from_q;
  logic [ NUM_LANES-1:0] search_mask_q;
  logic                  search_q;
  logic                  launch;
  logic [     LaneW-1:0] launch_lane;

  // Indices run to 55. The vectors are padded to 64 entries so every read is defined.
  logic [(1<<LaneW)-1:0] adapting_padded;
  logic [(1<<LaneW)-1:0] in_flight_padded;

  assign adapting_padded = (1 << LaneW)'(adapting);
  assign in_flight_padded = (1 << LaneW)'(in_flight);
  assign launch = slot_in.first && candidate_valid_q && adapting_padded[candidate_q] &&
      !restart_now && !snap_job_i.capture && !ctl_i.con_hold && !borrow &&
      !in_flight_padded[candidate_q];
  assign launch_lane = candidate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q       <= '0;
      candidate_valid_q <= 1'b0;
      search_from_q     <= '0;
      search_mask_q     <= '0;
      search_q          <= 1'b0;
    end else if (slot_in.first) begin
      search_mask_q <= adapting;
      search_q      <= 1'b1;
      if (restart_now) begin
        search_from_q <= '0;
      end else if (launch) begin
        search_from_q <= (launch_lane == LaneW'(NUM_LANES - 1)) ? '0 : launch_lane + 1'b1;
      end else if (candidate_valid_q) begin
        search_from_q <= candidate_q;
      end
    end else if (search_q) begin
      {candidate_valid_q, candidate_q} <= lane_first_from(search_mask_q, search_from_q);
      search_q <= 1'b0;
    end
  end

  // GRADIENT LANE SELECTION
  logic [Lanes-1:0] grad_second;
  logic [Lanes-1:0] grad_enable;
  logic [Lanes-1:0] grad_echo;
  logic err_matches;
  logic [TAG_EPOCH_W-1:0] delay_now;

  // The delay follows the rate taken at the first slot, like the rest of the block context.
  assign delay_now   = TAG_EPOCH_W'((ctl_i.rate == RATE_2G5) ? Delay2g5 : Delay5g);
  assign err_matches = serr_started && (serr_epoch == slot_in.epoch - delay_now);

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LanesPerPair; lane++) begin
        logic        [$clog2(Lanes)-1:0] index;
        int unsigned                     part_a;
        int unsigned                     part_b;
        logic                            second;
        index = ($clog2(Lanes))'(pair * LanesPerPair + lane);
        part_a = pair * NUM_PARTS + grad_lane_part(lane, 1'b0);
        part_b = pair * NUM_PARTS + grad_lane_part(lane, 1'b1);
        second = (adapting[part_a] && adapting[part_b]) ? slot_in.epoch[0] : adapting[part_b];
        grad_second[index] = second;
        grad_enable[index] = (second ? adapting[part_b] : adapting[part_a]) && err_matches &&
            !restart_now && !(second ? in_flight[part_b] : in_flight[part_a]) &&
            !(launch && launch_lane == LaneW'(second ? part_b : part_a));
        grad_echo[index] = part_is_echo(grad_lane_part(lane, second));
      end
    end
  end

  // BLOCK CONTEXT AT THE GRADIENT STAGE
  logic [      Lanes-1:0] grad_second_q;
  logic [      Lanes-1:0] grad_enable_q;
  logic [      Lanes-1:0] grad_echo_q;
  logic [            4:0] mu_echo_q;
  logic [            4:0] mu_next_q;
  exp_t [  NUM_PAIRS-1:0] serr_exp_q;
  logic [TAG_EPOCH_W-1:0] serr_epoch_q;
  logic                   clear_q;
  logic [  NUM_LANES-1:0] zero_q;
  logic                   launch_q;
  logic [      LaneW-1:0] launch_lane_q;
  logic [TAG_EPOCH_W-1:0] block_epoch_q;
  logic [TAG_EPOCH_W-1:0] block_delay_q;
  logic                   delay_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_delay_q <= TAG_EPOCH_W'(Delay5g);
      delay_short_q <= 1'b0;
      grad_second_q <= '0;
      grad_enable_q <= '0;
      grad_echo_q   <= '0;
      mu_echo_q     <= '0;
      mu_next_q     <= '0;
      serr_exp_q    <= '0;
      serr_epoch_q  <= '0;
      clear_q       <= 1'b0;
      zero_q        <= '0;
      launch_q      <= 1'b0;
      launch_lane_q <= '0;
      block_epoch_q <= '0;
    end else if (slot_in.first) begin
      grad_second_q <= grad_second;
      grad_enable_q <= grad_enable;
      grad_echo_q   <= grad_echo;
      mu_echo_q     <= ctl_i.mu_echo;
      mu_next_q     <= ctl_i.mu_next;
      serr_exp_q    <= serr_exp;
      serr_epoch_q  <= serr_epoch;
      clear_q       <= restart_now;
      zero_q        <= restart_now ? '1 : ~active;
      launch_q      <= launch;
      launch_lane_q <= launch_lane;
      block_epoch_q <= slot_in.epoch;
      block_delay_q <= delay_now;
      delay_short_q <= ctl_i.rate == RATE_2G5;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      if (restart_now) begin
        flight_q <= '0;
      end else if (launch) begin
        flight_q[slot_in.epoch[InFlightW-1:0]] <= '{
            valid: 1'b1,
            pair: pair_of(launch_lane),
            part: part_of(launch_lane),
            epoch: slot_in.epoch
        };
      end
      if (merge_take) begin
        flight_q[armed_q.entry].valid <= 1'b0;
      end
    end
  end

  // GRADIENT LANES
  logic signed [Lanes-1:0][1:0][DeltaW-1:0] grad_delta;

  abt_update_grad u_grad (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .grad_stage_i (stage_q[StageGrad]),
      .shift_first_i(stage_q[StageGrad+1].first),
      .delay_short_i(delay_short_q),
      .grad_second_i(grad_second_q),
      .grad_enable_i(grad_enable_q),
      .grad_echo_i  (grad_echo_q),
      .mu_echo_i    (mu_echo_q),
      .mu_next_i    (mu_next_q),
      .serr_exp_i   (serr_exp_q),
      .serr_i       (serr),
      .fdl_rd_i     (fdl_rd_i),
      .fdl_exp_i    (fdl_exp_i),
      .delta_o      (grad_delta)
  );

  // CONSTRAINT RESULTS
  // A result is taken only if its tag names a launch still in flight. It is merged into the
  // first sweep whose merge read starts after the result's first slot.
  assign expected = flight_q[con_i.tag.epoch[InFlightW-1:0]];
  assign accept = con_i.valid && con_i.first && con_i.tag.kind == XF_CON_FFT &&
      expected.valid && expected.pair == con_i.tag.pair && expected.part == con_i.tag.part &&
      expected.epoch == con_i.tag.epoch && !restart_now;
  assign merge_take = stage_q[StageMergeRead].first && armed_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      armed_q   <= '0;
      merge_q   <= '0;
    end else begin
      // A result cut by a pipeline restart ends without last.
      if ((con_i.valid && con_i.last) || ctl_i.pipe_restart) begin
        writing_q <= 1'b0;
      end else if (accept) begin
        writing_q <= 1'b1;
      end

      if (accept) begin
        armed_q <= '{
            valid: 1'b1,
            pair: con_i.tag.pair,
            part: con_i.tag.part,
            entry: con_i.tag.epoch[InFlightW-1:0],
            exp: con_i.exp
        };
      end else if (merge_take || restart_now) begin
        armed_q.valid <= 1'b0;
      end

      if (stage_q[StageMergeRead].first) begin
        merge_q <= armed_q;
      end
    end
  end

  xf_cplx_t merge_rd;

  abt_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(xf_cplx_t))
  ) u_merge_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (stage_q[StageMergeRead].valid),
      .rd_addr_i(stage_q[StageMergeRead].slot),
      .rd_data_o(merge_rd),
      .wr_en_i  (con_i.valid && (accept || writing_q)),
      .wr_addr_i(con_i.idx),
      .wr_data_i(con_i.data)
  );

  // Correction in coefficient LSBs, negated and rounded: -C * 2^(exp + COEF_FRAC). Shifts
  // above the window saturate.
  localparam int signed CorrOffset = 24;
  // The right shift stops at -17, where every correction rounds to zero. Stopping at -7 would
  // apply a correction below that range up to 256 times too large.
  localparam int signed CorrShiftMin = -(XF_W + 1);

  function automatic logic signed [DeltaW-1:0] correction(logic signed [XF_W-1:0] value,
                                                          exp_t exponent);
    localparam int unsigned WideW = XF_W + CorrOffset + 2;
    int signed               shift;
    logic signed [WideW-1:0] wide;
    shift = int'(exponent) - CON_EXP_BIAS + int'(COEF_FRAC);
    if (shift > CorrOffset) begin
      shift = CorrOffset;
    end
    if (shift < CorrShiftMin) begin
      shift = CorrShiftMin;
    end
    wide = -(WideW'(value) <<< CorrOffset);
    if (shift < CorrOffset) begin
      wide = wide + (WideW'(1) <<< (CorrOffset - 1 - shift));
    end
    wide = wide >>> (CorrOffset - shift);
    if (wide > WideW'((1 <<< (DeltaW - 1)) - 1)) begin
      return DeltaW'((1 <<< (DeltaW - 1)) - 1);
    end
    if (wide < -WideW'(1 <<< (DeltaW - 1))) begin
      return DeltaW'(1 <<< (DeltaW - 1));
    end
    return DeltaW'(wide);
  endfunction

  logic signed [1:0][DeltaW-1:0] merge_delta_q;

  always_ff @(posedge clk_i) begin
    merge_delta_q[0] <= correction(merge_rd.re, merge_q.exp);
    merge_delta_q[1] <= correction(merge_rd.im, merge_q.exp);
  end

  // WRITE CONTEXT
  logic [      Lanes-1:0] write_second_q;
  logic [      Lanes-1:0] write_apply_q;
  logic [      Lanes-1:0] write_merge_q;
  logic [  NUM_LANES-1:0] write_zero_q;
  logic                   write_launch_q;
  logic [      LaneW-1:0] write_launch_lane_q;
  logic [TAG_EPOCH_W-1:0] write_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_second_q      <= '0;
      write_apply_q       <= '0;
      write_merge_q       <= '0;
      write_zero_q        <= '0;
      write_launch_q      <= 1'b0;
      write_launch_lane_q <= '0;
      write_epoch_q       <= '0;
    end else if (stage_q[StageWrite-1].first) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int lane = 0; lane < LanesPerPair; lane++) begin
          logic [$clog2(Lanes)-1:0] index;
          logic                     merge_here;
          index = ($clog2(Lanes))'(pair * LanesPerPair + lane);
          merge_here = merge_q.valid && !clear_q && merge_q.pair == PAIR_W'(pair) &&
              part_grad_lane(int'(merge_q.part)) == lane;
          write_merge_q[index] <= merge_here;
          write_second_q[index] <= merge_here ? (int'(merge_q.part) == grad_lane_part(
              lane, 1'b1
          )) : grad_second_q[index];
          write_apply_q[index] <= merge_here || grad_enable_q[index];
        end
      end
      write_zero_q        <= zero_q;
      write_launch_q      <= launch_q;
      write_launch_lane_q <= launch_lane_q;
      write_epoch_q       <= block_epoch_q;
    end
  end

  // CAPTURE AND RESTORE
  logic       [      NUM_LANES-1:0] restore;
  coef_cplx_t [NUM_RES_STREAMS-1:0] restore_coef;
  coef_cplx_t                       tap_coef;

  abt_update_snap u_snap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snap_job_i    (snap_job_i),
      .active_i      (active),
      .restart_i     (restart_now),
      .abort_i       (ctl_i.restore_abort),
      .sweep_first_i (slot_in.first),
      .res_valid_i   (stage_q[StageRestore].valid),
      .res_first_i   (stage_q[StageRestore].first),
      .res_slot_i    (stage_q[StageRestore].slot),
      .tap_valid_i   (stage_q[StageWrite].valid),
      .tap_first_i   (stage_q[StageWrite].first),
      .tap_last_i    (stage_q[StageWrite].last),
      .tap_slot_i    (stage_q[StageWrite].slot),
      .coef_rd_i     (coef_rd_i),
      .launch_lane_i (write_launch_lane_q),
      .res_i         (res_i),
      .cap_o         (cap_o),
      .cap_fft_o     (cap_fft_o),
      .restore_o     (restore),
      .restore_coef_o(restore_coef),
      .tap_coef_o    (tap_coef)
  );

  // COEFFICIENT WRITE
  function automatic logic signed [COEF_W-1:0] coef_add(logic signed [COEF_W-1:0] coef,
                                                        logic signed [DeltaW-1:0] delta);
    logic signed [DeltaW:0] total;
    total = (DeltaW + 1)'(coef) + (DeltaW + 1)'(delta);
    if (total > (DeltaW + 1)'((1 <<< (COEF_W - 1)) - 1)) begin
      return COEF_W'((1 <<< (COEF_W - 1)) - 1);
    end
    if (total < -(DeltaW + 1)'(1 <<< (COEF_W - 1))) begin
      return COEF_W'(1 <<< (COEF_W - 1));
    end
    return COEF_W'(total);
  endfunction

  coef_word_t coef_next;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LanesPerPair; lane++) begin
        int unsigned index;
        int unsigned lane_a;
        int unsigned lane_b;
        coef_cplx_t chosen;
        coef_cplx_t updated;
        logic signed [DeltaW-1:0] delta_re;
        logic signed [DeltaW-1:0] delta_im;
        index = pair * LanesPerPair + lane;
        lane_a = pair * NUM_PARTS + grad_lane_part(lane, 1'b0);
        lane_b = pair * NUM_PARTS + grad_lane_part(lane, 1'b1);
        chosen = write_second_q[index] ? coef_rd_i[lane_b] : coef_rd_i[lane_a];
        delta_re = write_merge_q[index] ? merge_delta_q[0] : grad_delta[index][0];
        delta_im = write_merge_q[index] ? merge_delta_q[1] : grad_delta[index][1];
        updated.re = coef_add(chosen.re, delta_re);
        updated.im = coef_add(chosen.im, delta_im);

        coef_next[lane_a] = coef_rd_i[lane_a];
        coef_next[lane_b] = coef_rd_i[lane_b];
        if (write_apply_q[index]) begin
          if (write_second_q[index]) begin
            coef_next[lane_b] = updated;
          end else begin
            coef_next[lane_a] = updated;
          end
        end
        if (restore[lane_a]) begin
          coef_next[lane_a] = restore_coef[lane_a%NUM_RES_STREAMS];
        end
        if (restore[lane_b]) begin
          coef_next[lane_b] = restore_coef[lane_b%NUM_RES_STREAMS];
        end
        if (write_zero_q[lane_a]) begin
          coef_next[lane_a] = '0;
        end
        if (write_zero_q[lane_b]) begin
          coef_next[lane_b] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_wr_valid_o <= 1'b0;
      coef_wr_slot_o  <= '0;
    end else begin
      coef_wr_valid_o <= stage_q[StageWrite].valid;
      coef_wr_slot_o  <= stage_q[StageWrite].slot;
    end
  end

  always_ff @(posedge clk_i) begin
    coef_wr_o <= coef_next;
  end

  // CONSTRAINT LAUNCH
  abt_update_launch u_launch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tap_i            (stage_q[StageWrite]),
      .launch_coef_i    (tap_coef),
      .coef_wr_valid_i  (coef_wr_valid_o),
      .coef_wr_i        (coef_wr_o),
      .candidate_i      (candidate_q),
      .candidate_valid_i(candidate_valid_q),
      .launch_i         (write_launch_q),
      .launch_lane_i    (write_launch_lane_q),
      .launch_pair_i    (pair_of(write_launch_lane_q)),
      .launch_part_i    (part_of(write_launch_lane_q)),
      .launch_epoch_i   (write_epoch_q),
      .con_o            (con_o)
  );

  logic unused;
  assign unused = ^{timebase_i, ctl_i, slot_in, fdl_exp_i, merge_q.entry, tx_spec_i};

  // ASSERTIONS
  `ABT_ASSERT_NEXT(sweep_in_step, 1'b1, sweep_i[1] == $past(slot_in))
  `ABT_ASSERT_IMPLY(grad_uses_error_block, stage_q[StageGrad].first && (|grad_enable_q),
                    (block_epoch_q - serr_epoch_q) == block_delay_q)
  `ABT_ASSERT_IMPLY(launch_is_active, launch, active[launch_lane])
  `ABT_ASSERT(launch_not_captured, !(con_o.valid && cap_o.valid))
  `ABT_ASSERT_IMPLY(con_result_not_overlapping, con_i.valid && con_i.first, !writing_q)
  `ABT_ASSERT_IMPLY(con_result_known, con_i.valid, !$isunknown(con_i))
  `ABT_ASSERT_IMPLY(coef_wr_known, coef_wr_valid_o, !$isunknown(coef_wr_o))
  `ABT_ASSERT_IMPLY(merge_lane_in_flight, merge_take, flight_q[armed_q.entry].valid)
  `ABT_COVER(con_result_dropped,
             con_i.valid && con_i.first && con_i.tag.kind == XF_CON_FFT && !accept)
  `ABT_COVER(con_merged, merge_take)
  `ABT_COVER(flight_timed_out, launch && flight_q[slot_in.epoch[InFlightW-1:0]].valid)
  `ABT_COVER(error_block_missing, slot_in.first && !err_matches)

`ifdef ABT_ASSERTIONS_ON
  // Error stream shape, from the first block after reset or a pipeline restart, which may cut
  // the stream in the middle of a block.
  logic [SLOT_W:0] err_count_q;
  logic            err_synced_q;
  logic            err_live;

  assign err_live = err_spec_i[0].valid && (err_synced_q || err_spec_i[0].first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_count_q  <= '0;
      err_synced_q <= 1'b0;
    end else if (ctl_i.pipe_restart) begin
      err_count_q  <= '0;
      err_synced_q <= 1'b0;
    end else if (err_live) begin
      err_synced_q <= 1'b1;
      err_count_q  <= err_spec_i[0].last ? '0 : (err_spec_i[0].first ? 1 : err_count_q + 1'b1);
    end
  end

  `ABT_ASSERT_IMPLY(err_first_after_last, err_live && err_spec_i[0].first, err_count_q == '0)
  `ABT_ASSERT_IMPLY(err_block_length, err_live && err_spec_i[0].last,
                    err_count_q == (SLOT_W + 1)'(NUM_SLOTS - 1))
`endif

endmodule

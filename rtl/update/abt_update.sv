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
  localparam int unsigned GradProdW = SPEC_W + SERR_W + 1;
  localparam int unsigned GradSumW = GradProdW + 2;
  localparam int unsigned DeltaW = COEF_W + 1;
  localparam int unsigned ShiftW = 5;
  localparam int signed ShiftBias = 6;  // scaled error and power formats folded into the step
  localparam int unsigned ConDrop = COEF_W - XF_W;
  localparam int signed ConExp = int'(ConDrop) - int'(COEF_FRAC);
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
  // The filter bank's sweep, registered there, so both units see the same slots.
  sweep_stage_t                slot_in;
  sweep_stage_t [StageWrite:1] stage_q;

  `ABT_STATIC_ASSERT(StageWrite <= SWEEP_STAGES, "update stages past the bank's sweep")

  assign slot_in = sweep_i[0];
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
  logic [Lanes-1:0][4:0] grad_mu;
  logic err_matches;
  logic [TAG_EPOCH_W-1:0] delay_now;

  // The delay follows the rate taken at the first slot, like the rest of the block context.
  assign delay_now   = TAG_EPOCH_W'((ctl_i.rate == RATE_2G5) ? Delay2g5 : Delay5g);
  assign err_matches = serr_started && (serr_epoch == slot_in.epoch - delay_now);

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LanesPerPair; lane++) begin
        int unsigned index;
        int unsigned part_a;
        int unsigned part_b;
        logic        second;
        index = pair * LanesPerPair + lane;
        part_a = pair * NUM_PARTS + grad_lane_part(lane, 1'b0);
        part_b = pair * NUM_PARTS + grad_lane_part(lane, 1'b1);
        second = (adapting[part_a] && adapting[part_b]) ? slot_in.epoch[0] : adapting[part_b];
        grad_second[index] = second;
        grad_enable[index] = (second ? adapting[part_b] : adapting[part_a]) && err_matches &&
            !restart_now && !(second ? in_flight[part_b] : in_flight[part_a]) &&
            !(launch && launch_lane == LaneW'(second ? part_b : part_a));
        grad_mu[index] = part_is_echo(grad_lane_part(lane, second)) ? ctl_i.mu_echo : ctl_i.mu_next;
      end
    end
  end

  // BLOCK CONTEXT AT THE GRADIENT STAGE
  logic [      Lanes-1:0]      grad_second_q;
  logic [      Lanes-1:0]      grad_enable_q;
  logic [      Lanes-1:0][4:0] grad_mu_q;
  exp_t [  NUM_PAIRS-1:0]      serr_exp_q;
  logic [TAG_EPOCH_W-1:0]      serr_epoch_q;
  logic                        clear_q;
  logic [  NUM_LANES-1:0]      zero_q;
  logic                        launch_q;
  logic [      LaneW-1:0]      launch_lane_q;
  logic [TAG_EPOCH_W-1:0]      block_epoch_q;
  logic [TAG_EPOCH_W-1:0]      block_delay_q;
  logic                        delay_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_delay_q <= TAG_EPOCH_W'(Delay5g);
      delay_short_q <= 1'b0;
      grad_second_q <= '0;
      grad_enable_q <= '0;
      grad_mu_q     <= '0;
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
      grad_mu_q     <= grad_mu;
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

  // GRADIENT STEP SHIFTS
  // shift = mu + 6 - eX - eE, taken with the exponents of the delayed spectrum and the error.
  logic [Lanes-1:0][ShiftW-1:0] shift_next_q;
  logic [Lanes-1:0][ShiftW-1:0] shift_q;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_shift
    for (genvar lane = 0; lane < LanesPerPair; lane++) begin : g_lane
      localparam int unsigned Index = pair * LanesPerPair + lane;
      localparam int unsigned PartA = grad_lane_part(lane, 1'b0);
      localparam int unsigned PartB = grad_lane_part(lane, 1'b1);

      localparam int unsigned SourceA = part_source(pair, PartA);
      localparam int unsigned SourceB = part_source(pair, PartB);
      localparam int unsigned TapA5g = part_delay(PartA) + Delay5g;
      localparam int unsigned TapA2g5 = part_delay(PartA) + Delay2g5;
      localparam int unsigned TapB5g = part_delay(PartB) + Delay5g;
      localparam int unsigned TapB2g5 = part_delay(PartB) + Delay2g5;

      exp_t              spec_exp;
      exp_t              exp_a;
      exp_t              exp_b;
      logic signed [8:0] shift;

      assign exp_a = delay_short_q ? exp_t'(fdl_exp_i[SourceA][TapA2g5]) :
          exp_t'(fdl_exp_i[SourceA][TapA5g]);
      assign exp_b = delay_short_q ? exp_t'(fdl_exp_i[SourceB][TapB2g5]) :
          exp_t'(fdl_exp_i[SourceB][TapB5g]);
      assign spec_exp = grad_second_q[Index] ? exp_b : exp_a;
      assign shift = 9'(grad_mu_q[Index]) + 9'(ShiftBias) - 9'(spec_exp) - 9'(serr_exp_q[pair]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shift_next_q[Index] <= '0;
        end else if (stage_q[StageGrad].first) begin
          if (shift < 0) begin
            shift_next_q[Index] <= '0;
          end else if (shift > 9'((1 << ShiftW) - 1)) begin
            shift_next_q[Index] <= '1;
          end else begin
            shift_next_q[Index] <= ShiftW'(shift);
          end
        end
      end
    end
  end

  // The rounding constant of each lane is decoded when its shift is taken, to keep the decode
  // off the post-adder.
  logic signed [Lanes-1:0][GradSumW-1:0] round_bias_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q      <= '0;
      round_bias_q <= '0;
    end else if (stage_q[StageGrad+1].first) begin
      shift_q <= shift_next_q;
      for (int index = 0; index < Lanes; index++) begin
        round_bias_q[index] <= (shift_next_q[index] == '0) ? '0 :
            GradSumW'(1) <<< (shift_next_q[index] - 1'b1);
      end
    end
  end

  // GRADIENT LANES
  logic signed [Lanes-1:0][1:0][DeltaW-1:0] delta_q;

  function automatic logic signed [DeltaW-1:0] delta_round(logic signed [GradSumW-1:0] value,
                                                           logic [ShiftW-1:0] shift);
    logic signed [GradSumW-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > GradSumW'((1 <<< (DeltaW - 1)) - 1)) begin
      return DeltaW'((1 <<< (DeltaW - 1)) - 1);
    end
    if (shifted < -GradSumW'(1 <<< (DeltaW - 1))) begin
      return DeltaW'(1 <<< (DeltaW - 1));
    end
    return DeltaW'(shifted);
  endfunction

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar lane = 0; lane < LanesPerPair; lane++) begin : g_lane
      localparam int unsigned Index = pair * LanesPerPair + lane;
      localparam int unsigned PartA = grad_lane_part(lane, 1'b0);
      localparam int unsigned PartB = grad_lane_part(lane, 1'b1);

      spec_cplx_t                  spec;
      serr_cplx_t                  err;
      logic signed [   SERR_W-1:0] err_re_q;
      logic signed [     SPEC_W:0] spec_diff_q;
      logic signed [   SPEC_W-1:0] spec_im_q;
      logic signed [     SERR_W:0] err_sum_q;
      logic signed [   SPEC_W-1:0] spec_re_q;
      logic signed [     SERR_W:0] err_diff_q;
      logic signed [GradProdW-1:0] prod1_q;
      logic signed [GradProdW-1:0] prod2_q;
      logic signed [GradProdW-1:0] prod3_q;

      localparam int unsigned SourceA = part_source(pair, PartA);
      localparam int unsigned SourceB = part_source(pair, PartB);
      localparam int unsigned TapA5g = part_delay(PartA) + Delay5g;
      localparam int unsigned TapA2g5 = part_delay(PartA) + Delay2g5;
      localparam int unsigned TapB5g = part_delay(PartB) + Delay5g;
      localparam int unsigned TapB2g5 = part_delay(PartB) + Delay2g5;

      spec_cplx_t spec_a;
      spec_cplx_t spec_b;

      assign spec_a = delay_short_q ? fdl_rd_i[SourceA][TapA2g5] : fdl_rd_i[SourceA][TapA5g];
      assign spec_b = delay_short_q ? fdl_rd_i[SourceB][TapB2g5] : fdl_rd_i[SourceB][TapB5g];
      assign spec = grad_second_q[Index] ? spec_b : spec_a;
      assign err = serr[pair];

      // conj(X) * E. Slot 0 holds the real bins 0 and 64 and takes Xr*Er and Xi*Ei. There the
      // first product is zero and the other two carry Xr*Er and Xi*Ei, so the post-adders
      // need no select.
      always_ff @(posedge clk_i) begin
        if (grad_enable_q[Index] && stage_q[StageGrad].valid) begin
          if (stage_q[StageGrad].slot == '0) begin
            err_re_q    <= '0;
            spec_diff_q <= (SPEC_W + 1)'(spec.re);
            spec_im_q   <= spec.re;
            err_sum_q   <= (SERR_W + 1)'(err.re);
            spec_re_q   <= spec.im;
            err_diff_q  <= (SERR_W + 1)'(err.im);
          end else begin
            err_re_q    <= err.re;
            spec_diff_q <= (SPEC_W + 1)'(spec.re) - (SPEC_W + 1)'(spec.im);
            spec_im_q   <= spec.im;
            err_sum_q   <= (SERR_W + 1)'(err.re) + (SERR_W + 1)'(err.im);
            spec_re_q   <= spec.re;
            err_diff_q  <= (SERR_W + 1)'(err.im) - (SERR_W + 1)'(err.re);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        prod1_q <= GradProdW'(err_re_q * spec_diff_q);
        prod2_q <= GradProdW'(spec_im_q * err_sum_q);
        prod3_q <= GradProdW'(spec_re_q * err_diff_q);
      end

      // The rounding constant joins the post-adder as a third operand.
      always_ff @(posedge clk_i) begin
        delta_q[Index][0] <= delta_round(
            GradSumW'(prod1_q) + GradSumW'(prod2_q) + round_bias_q[Index], shift_q[Index]
        );
        delta_q[Index][1] <= delta_round(
            GradSumW'(prod1_q) + GradSumW'(prod3_q) + round_bias_q[Index], shift_q[Index]
        );
      end

    end
  end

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

  // CAPTURE AND RESTORE
  logic       [      NUM_LANES-1:0] restore;
  coef_cplx_t [NUM_RES_STREAMS-1:0] restore_coef;

  abt_update_snap u_snap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .snap_job_i    (snap_job_i),
      .active_i      (active),
      .restart_i     (restart_now),
      .sweep_first_i (slot_in.first),
      .res_valid_i   (stage_q[StageRestore].valid),
      .res_first_i   (stage_q[StageRestore].first),
      .res_slot_i    (stage_q[StageRestore].slot),
      .tap_valid_i   (stage_q[StageWrite].valid),
      .tap_first_i   (stage_q[StageWrite].first),
      .tap_last_i    (stage_q[StageWrite].last),
      .tap_slot_i    (stage_q[StageWrite].slot),
      .coef_rd_i     (coef_rd_i),
      .res_i         (res_i),
      .cap_o         (cap_o),
      .cap_fft_o     (cap_fft_o),
      .restore_o     (restore),
      .restore_coef_o(restore_coef)
  );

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
        delta_re = write_merge_q[index] ? merge_delta_q[0] : delta_q[index][0];
        delta_im = write_merge_q[index] ? merge_delta_q[1] : delta_q[index][1];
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

  // CONSTRAINT LAUNCH WIDTH
  // The constraint IFFT rounds at a fixed fraction of its input scale, and that rounding is
  // left behind as the new tail of the partition. The launch is therefore scaled up by the peak
  // of the words written for the candidate in the sweep before, with one bit spare.
  localparam int unsigned ConShiftMax = ConDrop;
  localparam int unsigned ConShiftW = $clog2(ConShiftMax + 1);

  function automatic logic [COEF_W-2:0] magnitude_bits(logic signed [COEF_W-1:0] value);
    return value[COEF_W-2:0] ^ {(COEF_W - 1) {value[COEF_W-1]}};
  endfunction

  // Largest k <= ConShiftMax that keeps the peak below 2^(XF_W - 2) after the launch rounding
  function automatic logic [ConShiftW-1:0] con_shift_of(logic [COEF_W-2:0] bits);
    con_shift_of = '0;
    for (int k = 1; k <= int'(ConShiftMax); k++) begin
      if ((bits >> (XF_W - 2 + ConDrop - k)) == '0) begin
        con_shift_of = ConShiftW'(k);
      end
    end
  endfunction

  coef_cplx_t                 measure_coef;
  logic       [    LaneW-1:0] measure_lane;
  logic                       measure_first_q;
  logic       [    LaneW-1:0] peak_lane_q;
  logic       [   COEF_W-2:0] peak_bits_q;
  logic       [   COEF_W-2:0] peak_bits_all;
  logic                       peak_valid_q;
  logic       [ConShiftW-1:0] con_shift_now;
  logic       [ConShiftW-1:0] con_shift_q;

  // The written word is measured, so a restore or merge in the measuring sweep is seen.
  assign measure_lane = measure_first_q ? candidate_q : peak_lane_q;

  assign measure_coef = lane_coef(coef_wr_o, measure_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_first_q <= 1'b0;
      peak_lane_q     <= '0;
      peak_bits_q     <= '0;
      peak_valid_q    <= 1'b0;
    end else begin
      measure_first_q <= stage_q[StageWrite].valid && stage_q[StageWrite].first;
      if (coef_wr_valid_o && measure_first_q) begin
        peak_lane_q  <= candidate_q;
        peak_valid_q <= candidate_valid_q;
        peak_bits_q  <= magnitude_bits(measure_coef.re) | magnitude_bits(measure_coef.im);
      end else if (coef_wr_valid_o) begin
        peak_bits_q <= peak_bits_all;
      end
    end
  end

  // At 5G the last word of the measuring sweep is still being written when the launch starts,
  // so it joins the peak here.
  always_comb begin
    peak_bits_all = peak_bits_q;
    if (coef_wr_valid_o && !measure_first_q) begin
      peak_bits_all = peak_bits_q | magnitude_bits(measure_coef.re) |
          magnitude_bits(measure_coef.im);
    end
  end

  always_comb begin
    con_shift_now = con_shift_q;
    if (stage_q[StageWrite].first) begin
      con_shift_now = (peak_valid_q && peak_lane_q == write_launch_lane_q) ?
          con_shift_of(peak_bits_all) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      con_shift_q <= '0;
    end else if (stage_q[StageWrite].valid && stage_q[StageWrite].first) begin
      con_shift_q <= con_shift_now;
    end
  end

  // CONSTRAINT LAUNCH TAP
  function automatic logic signed [XF_W-1:0] con_round(logic signed [COEF_W-1:0] value,
                                                       logic [ConShiftW-1:0] shift);
    logic signed [COEF_W:0] rounded;
    int unsigned            drop;
    drop = ConDrop - int'(shift);
    rounded = (COEF_W + 1)'(value);
    if (drop > 0) begin
      rounded = (rounded + (COEF_W + 1)'(1 <<< (drop - 1))) >>> drop;
    end
    if (rounded > (COEF_W + 1)'((1 <<< (XF_W - 1)) - 1)) begin
      return XF_W'((1 <<< (XF_W - 1)) - 1);
    end
    if (rounded < -(COEF_W + 1)'(1 <<< (XF_W - 1))) begin
      return XF_W'(1 <<< (XF_W - 1));
    end
    return XF_W'(rounded);
  endfunction

  coef_cplx_t launch_coef;

  assign launch_coef = lane_coef(coef_rd_i, write_launch_lane_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      con_o <= '0;
    end else begin
      con_o.valid <= write_launch_q && stage_q[StageWrite].valid;
      con_o.first <= write_launch_q && stage_q[StageWrite].first;
      con_o.last <= write_launch_q && stage_q[StageWrite].last;
      con_o.idx <= stage_q[StageWrite].slot;
      con_o.exp <= XF_EXP_W'(ConExp - int'(con_shift_now) + CON_EXP_BIAS);
      con_o.tag <= '{
          kind: XF_CON_IFFT,
          pair: pair_of(write_launch_lane_q),
          part: part_of(write_launch_lane_q),
          epoch: write_epoch_q
      };
      if (write_launch_q && stage_q[StageWrite].valid) begin
        con_o.data.re <= con_round(launch_coef.re, con_shift_now);
        con_o.data.im <= con_round(launch_coef.im, con_shift_now);
      end else begin
        con_o.data <= '0;
      end
    end
  end

  logic unused;
  assign unused = ^{timebase_i, ctl_i, slot_in, fdl_exp_i, merge_q.entry,
                    stage_q[StageWrite].epoch, tx_spec_i};

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(sweep_in_step, sweep_i[0].valid,
                    tx_spec_i[0].valid && tx_spec_i[0].idx == sweep_i[0].slot)
  `ABT_ASSERT_IMPLY(grad_uses_error_block, stage_q[StageGrad].first && (|grad_enable_q),
                    (block_epoch_q - serr_epoch_q) == block_delay_q)
  `ABT_ASSERT_IMPLY(launch_is_active, launch, active[launch_lane])
  `ABT_ASSERT_IMPLY(con_result_not_overlapping, con_i.valid && con_i.first, !writing_q)
  `ABT_ASSERT_IMPLY(con_result_known, con_i.valid, !$isunknown(con_i))
  `ABT_ASSERT_IMPLY(coef_wr_known, coef_wr_valid_o, !$isunknown(coef_wr_o))
  `ABT_ASSERT_IMPLY(merge_lane_in_flight, merge_take, flight_q[armed_q.entry].valid)
  `ABT_ASSERT_IMPLY(con_out_known, con_o.valid, !$isunknown(con_o))
  `ABT_ASSERT_IMPLY(con_launch_in_range, write_launch_q && stage_q[StageWrite].valid,
                    ((magnitude_bits(launch_coef.re) | magnitude_bits(launch_coef.im
                    )) >> (XF_W - 2 + ConDrop - int'(con_shift_now))) == '0 || con_shift_now == '0)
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

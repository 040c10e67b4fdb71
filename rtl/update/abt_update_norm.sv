// TX power per bin, reciprocal table and scaled error buffer of the coefficient update.
`include "abt_assert.svh"

module abt_update_norm
  import abt_pkg::*;
  import abt_canc_pkg::*;
  import abt_recip_seed_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input xf_stream_t [NUM_PAIRS-1:0] tx_spec_i,
    input xf_stream_t [NUM_PAIRS-1:0] err_spec_i,
    input logic restart_i,  // with the first slot of a sweep
    input logic rotate_i,  // the error is the slicer error
    input logic [NUM_PAIRS-1:0][NUM_SLOTS:0][1:0] quad_i,  // FFE phase quadrant per slot
    input logic [NUM_PAIRS-1:0] quad_valid_i,
    output serr_cplx_t [NUM_PAIRS-1:0] serr_o,  // slot of tx_spec_i, a cycle later
    output logic serr_started_o,
    output logic [TAG_EPOCH_W-1:0] serr_epoch_o,  // newest scaled error block
    output logic [NUM_PAIRS-1:0][XF_EXP_W-1:0] serr_exp_o
);

  // FORMATS
  localparam int unsigned PowW = 18;  // power in units of 2^PowShift
  localparam int signed PowShift = 10;
  localparam int unsigned PowAlpha = 3;  // smoothing shift per refresh
  localparam int unsigned SumW = PowW + 3;
  localparam int unsigned Floor = 1 << 12;  // added to the summed power
  localparam int unsigned LeadW = $clog2(SumW);
  localparam int unsigned MantW = 16;  // u1.15 normalized sum
  localparam int unsigned RecipW = 16;  // u0.16 reciprocal mantissa
  localparam int unsigned ErrShift = 3;  // scaled error LSB beyond the reciprocal exponent
  localparam int unsigned SquareW = 2 * SPEC_W;
  localparam int unsigned NumBins = NUM_SLOTS + 1;
  localparam int unsigned TopBin = NUM_SLOTS;

  // RECIPROCAL PIPELINE STAGES (cycle after the TX spectrum slot arrives)
  localparam int unsigned StagePowRead = 1;
  localparam int unsigned StagePowWrite = 3;
  localparam int unsigned StageRecipWrite = 9;

  typedef logic signed [XF_EXP_W-1:0] exp_t;

  function automatic logic [SLOT_W:0] bin_of(logic [SLOT_W-1:0] slot);
    return (SLOT_W + 1)'(slot);
  endfunction

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [SLOT_W-1:0] slot;
    logic              odd;
    logic [PAIR_W-1:0] pair;
    logic              init;   // the refreshed pair already holds a power estimate
    exp_t              exp;    // stored exponent of the refreshed spectrum
  } pow_ctl_t;

  // SLOT CONTROL
  pow_ctl_t                 slot_in;
  pow_ctl_t                 stage_q       [StageRecipWrite:1];
  logic                     odd_q;
  logic     [   PAIR_W-1:0] pow_pair_q;
  logic     [NUM_PAIRS-1:0] pow_init_q;
  logic     [NUM_PAIRS-1:0] pow_init_next;
  logic                     refreshed_q;

  // A stream is joined at its next first slot, so a reset in mid-block drops the rest of it.
  logic                     tx_synced_q;
  logic                     tx_live;

  assign tx_live = tx_spec_i[0].valid && (tx_synced_q || tx_spec_i[0].first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_synced_q <= 1'b0;
    end else if (tx_spec_i[0].valid && tx_spec_i[0].first) begin
      tx_synced_q <= 1'b1;
    end
  end

  logic              new_block;
  logic [PAIR_W-1:0] block_pair;

  assign new_block  = tx_live && tx_spec_i[0].first;
  assign block_pair = tx_spec_i[0].tag.epoch[PAIR_W-1:0];

  always_comb begin
    slot_in.valid = tx_live;
    slot_in.first = new_block;
    slot_in.last = tx_live && tx_spec_i[0].last;
    slot_in.slot = tx_spec_i[0].idx;
    slot_in.odd = new_block ? tx_spec_i[0].tag.epoch[0] : odd_q;
    slot_in.pair = new_block ? block_pair : pow_pair_q;
    slot_in.init = new_block ? pow_init_next[block_pair] : stage_q[1].init;
    slot_in.exp   = new_block ? exp_t'(tx_spec_i[block_pair].exp + XF_EXP_W'(SPEC_DROP)) :
        stage_q[1].exp;
  end

  // A pair counts as initialized from the sweep after its first refresh. Its last power
  // write can land after the next sweep has started, so the flag moves at the sweep start
  // and each refresh carries its own copy down the pipeline.
  always_comb begin
    pow_init_next = pow_init_q;
    if (refreshed_q) begin
      pow_init_next[pow_pair_q] = 1'b1;
    end
    if (restart_i) begin
      pow_init_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_init_q  <= '0;
      refreshed_q <= 1'b0;
    end else if (slot_in.first) begin
      pow_init_q  <= pow_init_next;
      refreshed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q      <= 1'b0;
      pow_pair_q <= '0;
      for (int stage = 1; stage <= StageRecipWrite; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      if (slot_in.first) begin
        odd_q      <= slot_in.odd;
        pow_pair_q <= slot_in.pair;
      end
      stage_q[1] <= slot_in;
      for (int stage = 2; stage <= StageRecipWrite; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // POWER OF ONE TX PAIR PER BLOCK
  spec_cplx_t              pow_spec_q;
  logic signed [SquareW:0] square_re_q;
  logic signed [SquareW:0] square_im_q;
  logic        [ PowW-1:0] inst_q;
  logic        [ PowW-1:0] inst_top_q;

  always_ff @(posedge clk_i) begin
    pow_spec_q.re <= spec_round(tx_spec_i[slot_in.pair].data.re);
    pow_spec_q.im <= spec_round(tx_spec_i[slot_in.pair].data.im);
  end

  always_ff @(posedge clk_i) begin
    square_re_q <= (SquareW + 1)'(pow_spec_q.re * pow_spec_q.re);
    square_im_q <= (SquareW + 1)'(pow_spec_q.im * pow_spec_q.im);
  end

  // Scales |X|^2 by 2^(2e - PowShift), saturating at the power width.
  function automatic logic [PowW-1:0] pow_scale(logic [SquareW:0] square, exp_t exponent);
    localparam int unsigned WideW = SquareW + 1 + 2 * (1 << (XF_EXP_W - 1));
    logic signed [XF_EXP_W+1:0] shift;
    logic        [   WideW-1:0] wide;
    shift = (XF_EXP_W + 2)'(exponent) * 2 - (XF_EXP_W + 2)'(PowShift);
    wide  = WideW'(square) << (1 << XF_EXP_W);
    wide  = wide >> ((1 << XF_EXP_W) - shift);
    if (wide >= WideW'(1 << PowW)) begin
      return '1;
    end
    return PowW'(wide);
  endfunction

  always_ff @(posedge clk_i) begin
    if (stage_q[2].slot == '0) begin
      inst_q     <= pow_scale($unsigned(square_re_q), stage_q[2].exp);
      inst_top_q <= pow_scale($unsigned(square_im_q), stage_q[2].exp);
    end else begin
      inst_q     <= pow_scale($unsigned(square_re_q) + $unsigned(square_im_q), stage_q[2].exp);
      inst_top_q <= '0;
    end
  end

  // POWER TABLE
  // One table of 65 bins per TX pair, bin 64 beside bin 0 in slot 0. Entries of a pair not
  // yet refreshed since the restart are left out of the sum by pow_init_q.
  logic [PowW-1:0] pow_rd_q      [NUM_PAIRS];
  logic [PowW-1:0] pow_top_q     [NUM_PAIRS];
  logic [PowW-1:0] pow_old_q;
  logic [PowW-1:0] pow_old_top_q;
  logic [PowW-1:0] pow_new;
  logic [PowW-1:0] pow_new_top;

  function automatic logic [PowW-1:0] pow_smooth(logic [PowW-1:0] old_value, logic [PowW-1:0] inst,
                                                 logic init);
    logic signed [PowW+1:0] step;
    if (!init) begin
      return inst;
    end
    step = ($signed((PowW + 2)'(inst)) - $signed((PowW + 2)'(old_value))) >>> PowAlpha;
    return PowW'((PowW + 2)'(old_value) + step);
  endfunction

  assign pow_new     = pow_smooth(pow_old_q, inst_q, stage_q[StagePowWrite].init);
  assign pow_new_top = pow_smooth(pow_old_top_q, inst_top_q, stage_q[StagePowWrite].init);

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pow
    logic [PowW-1:0] table_q[NumBins];
    logic            write;

    assign write = stage_q[StagePowWrite].valid && stage_q[StagePowWrite].pair == PAIR_W'(pair);

    always_ff @(posedge clk_i) begin
      if (write) begin
        table_q[bin_of(stage_q[StagePowWrite].slot)] <= pow_new;
        if (stage_q[StagePowWrite].slot == '0) begin
          table_q[TopBin] <= pow_new_top;
        end
      end
      pow_rd_q[pair]  <= table_q[bin_of(stage_q[StagePowRead].slot)];
      pow_top_q[pair] <= table_q[TopBin];
    end
  end

  always_ff @(posedge clk_i) begin
    pow_old_q     <= pow_rd_q[stage_q[StagePowRead+1].pair];
    pow_old_top_q <= pow_top_q[stage_q[StagePowRead+1].pair];
  end

  // SUMMED POWER
  // The mask of the sweep is held apart because the last slot of a sweep is summed after
  // the next sweep has started.
  logic [NUM_PAIRS-1:0] sum_mask_q;
  logic [SumW-1:0] sum_low_q;
  logic [SumW-1:0] sum_high_q;
  logic [SumW-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    logic [PowW-1:0] term[NUM_PAIRS];
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      term[pair] = (stage_q[2].slot == '0 && stage_q[2].odd) ? pow_top_q[pair] : pow_rd_q[pair];
      if (!sum_mask_q[pair]) begin
        term[pair] = '0;
      end
    end
    if (stage_q[1].first) begin
      sum_mask_q <= pow_init_q;
    end
    sum_low_q  <= SumW'(term[0]) + SumW'(term[1]);
    sum_high_q <= SumW'(term[2]) + SumW'(term[3]) + SumW'(Floor);
    sum_q      <= sum_low_q + sum_high_q;
  end

  // RECIPROCAL: SEED AND ONE NEWTON STEP
  logic [             LeadW-1:0] lead_q         [7:5];
  logic [             MantW-1:0] mant_q         [6:5];
  logic [      RECIP_SEED_W-1:0] seed_q         [8:6];
  logic [MantW+RECIP_SEED_W-1:0] estimate_q;
  logic [             MantW-1:0] correction_q;
  logic [MantW+RECIP_SEED_W-1:0] refined_q;
  logic [             LeadW-1:0] refined_lead_q;

  function automatic logic [LeadW-1:0] lead_one(logic [SumW-1:0] value);
    lead_one = '0;
    for (int bit_index = 0; bit_index < SumW; bit_index++) begin
      if (value[bit_index]) begin
        lead_one = LeadW'(bit_index);
      end
    end
  endfunction

  always_ff @(posedge clk_i) begin
    // stage 4: normalize the sum to [1, 2)
    mant_q[5] <= MantW'((sum_q << (LeadW'(SumW - 1) - lead_one(sum_q))) >> (SumW - MantW));
    lead_q[5] <= lead_one(sum_q);

    // stage 5: seed
    seed_q[6] <= RECIP_SEED[mant_q[5][MantW-2-:RECIP_INDEX_W]];
    mant_q[6] <= mant_q[5];
    lead_q[6] <= lead_q[5];

    // stage 6: m * y0
    estimate_q <= mant_q[6] * seed_q[6];
    seed_q[7] <= seed_q[6];
    lead_q[7] <= lead_q[6];

    // stage 7: 2 - m * y0 in u1.15
    correction_q <= MantW'(((MantW + RECIP_SEED_W + 1)'(2 << (MantW + RECIP_SEED_W - 1)) -
                            (MantW + RECIP_SEED_W + 1)'(estimate_q)) >> RECIP_SEED_W);
    seed_q[8] <= seed_q[7];
    refined_lead_q <= lead_q[7];

    // stage 8: y0 * (2 - m * y0)
    refined_q <= seed_q[8] * correction_q;
  end

  // RECIPROCAL TABLE
  localparam int unsigned RefinedDrop = MantW + RECIP_SEED_W - 1 - RecipW;

  logic [RecipW-1:0] recip_q        [NumBins];
  logic [ LeadW-1:0] recip_lead_q   [NumBins];
  logic [ LeadW-1:0] write_lead_q;
  logic [       1:0] recip_passes_q;

  function automatic logic [RecipW-1:0] recip_round(logic [MantW+RECIP_SEED_W-1:0] value);
    logic [MantW+RECIP_SEED_W:0] rounded;
    rounded = ((MantW + RECIP_SEED_W + 1)'(value) + (1 << (RefinedDrop - 1))) >> RefinedDrop;
    if (rounded >= (1 << RecipW)) begin
      return '1;
    end
    return RecipW'(rounded);
  endfunction

  always_ff @(posedge clk_i) begin
    write_lead_q <= refined_lead_q;
    if (stage_q[StageRecipWrite].valid) begin
      if (stage_q[StageRecipWrite].slot == '0 && stage_q[StageRecipWrite].odd) begin
        recip_q[TopBin]      <= recip_round(refined_q);
        recip_lead_q[TopBin] <= write_lead_q;
      end else begin
        recip_q[bin_of(stage_q[StageRecipWrite].slot)]      <= recip_round(refined_q);
        recip_lead_q[bin_of(stage_q[StageRecipWrite].slot)] <= write_lead_q;
      end
    end
  end

  // Both halves of slot 0 hold a reciprocal after two passes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_passes_q <= '0;
    end else if (stage_q[StageRecipWrite].last && recip_passes_q != 2'd2) begin
      recip_passes_q <= recip_passes_q + 1'b1;
    end
  end

  // ERROR SCALING
  localparam int unsigned ErrProdW = SERR_W + RecipW + 1;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic [SLOT_W-1:0]      slot;
    logic [TAG_EPOCH_W-1:0] epoch;
  } err_ctl_t;

  err_ctl_t                                       err_in;
  err_ctl_t                                       err_q         [3:1];
  xf_cplx_t    [NUM_PAIRS-1:0]                    err_data_q;
  exp_t        [NUM_PAIRS-1:0]                    err_exp_q     [3:1];
  logic        [   RecipW-1:0]                    err_recip_q   [  2];
  logic        [    LeadW-1:0]                    err_lead_q    [  2];
  logic        [      LeadW:0]                    err_shift_q   [  2];
  logic signed [NUM_PAIRS-1:0][1:0][ErrProdW-1:0] err_prod_q;
  serr_cplx_t  [NUM_PAIRS-1:0]                    serr_wr_q;
  logic                                           recip_ready_q;

  logic                                           err_synced_q;
  logic                                           err_live;

  assign err_live = err_spec_i[0].valid && (err_synced_q || err_spec_i[0].first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_synced_q <= 1'b0;
    end else if (err_spec_i[0].valid && err_spec_i[0].first) begin
      err_synced_q <= 1'b1;
    end
  end

  assign err_in = '{
          valid: err_live,
          first: err_live && err_spec_i[0].first,
          slot: err_spec_i[0].idx,
          epoch: err_spec_i[0].tag.epoch
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= 3; stage++) begin
        err_q[stage]     <= '0;
        err_exp_q[stage] <= '0;
      end
      recip_ready_q <= 1'b0;
    end else begin
      err_q[1] <= err_in;
      err_q[2] <= err_q[1];
      err_q[3] <= err_q[2];
      if (err_in.first) begin
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          err_exp_q[1][pair] <= err_spec_i[pair].exp;
        end
      end
      err_exp_q[2]  <= err_exp_q[1];
      err_exp_q[3]  <= err_exp_q[2];
      recip_ready_q <= recip_passes_q == 2'd2;
    end
  end

  // SLICER ERROR ROTATION
  // The slicer error reaches the canceller through the FFE, so each bin is turned back by the
  // FFE phase rounded to a quadrant. A pair without quadrants since its last restart gives a
  // zero error, because an unrotated bin may point away from the solution.
  logic                 rotate_q;
  logic [NUM_PAIRS-1:0] hold_q;
  logic                 rotate;
  logic [NUM_PAIRS-1:0] hold;

  assign rotate = err_in.first ? rotate_i : rotate_q;
  assign hold   = err_in.first ? (rotate_i ? ~quad_valid_i : '0) : hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= 1'b0;
      hold_q   <= '0;
    end else if (err_in.first) begin
      rotate_q <= rotate;
      hold_q   <= hold;
    end
  end

  function automatic logic signed [XF_W-1:0] negate(logic signed [XF_W-1:0] value);
    if (value == {1'b1, {(XF_W - 1) {1'b0}}}) begin
      return {1'b0, {(XF_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // Multiplies by (-j)^quad. Slot 0 holds the real bins 0 and 64, whose quadrant is 0 or 2.
  function automatic xf_cplx_t err_rotate(xf_cplx_t value, logic [1:0] quad, logic top_negative,
                                          logic real_pair);
    xf_cplx_t turned;
    if (real_pair) begin
      turned.re = quad[1] ? negate(value.re) : value.re;
      turned.im = top_negative ? negate(value.im) : value.im;
    end else begin
      case (quad)
        2'd1: begin
          turned.re = value.im;
          turned.im = negate(value.re);
        end
        2'd2: begin
          turned.re = negate(value.re);
          turned.im = negate(value.im);
        end
        2'd3: begin
          turned.re = negate(value.im);
          turned.im = value.re;
        end
        default: turned = value;
      endcase
    end
    return turned;
  endfunction

  // stage 0: rotation, reciprocal of the slot, bin 64 for the imaginary half of slot 0
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (!rotate) begin
        err_data_q[pair] <= err_spec_i[pair].data;
      end else if (hold[pair]) begin
        err_data_q[pair] <= '0;
      end else begin
        err_data_q[pair] <= err_rotate(
            err_spec_i[pair].data,
            quad_i[pair][bin_of(
                err_in.slot
            )],
            quad_i[pair][TopBin][1],
            err_in.slot == '0
        );
      end
    end
    err_recip_q[0] <= recip_q[bin_of(err_in.slot)];
    err_lead_q[0] <= recip_lead_q[bin_of(err_in.slot)];
    err_recip_q[1] <= (err_in.slot == '0) ? recip_q[TopBin] : recip_q[bin_of(err_in.slot)];
    err_lead_q[1] <= (err_in.slot == '0) ? recip_lead_q[TopBin] : recip_lead_q[bin_of(err_in.slot)];
  end

  // stage 1: E * R
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      err_prod_q[pair][0] <= ErrProdW'(err_data_q[pair].re * $signed({1'b0, err_recip_q[0]}));
      err_prod_q[pair][1] <= ErrProdW'(err_data_q[pair].im * $signed({1'b0, err_recip_q[1]}));
    end
    // The shift less one is worked out here, off the stage 2 path
    for (int half = 0; half < 2; half++) begin
      err_shift_q[half] <= (LeadW + 1)'(err_lead_q[half]) + (LeadW + 1)'(ErrShift - 1);
    end
  end

  // stage 2: drop the reciprocal exponent, round and saturate
  // Rounded half up as an increment between two shifts, which is shorter than a wide add of the
  // half LSB ahead of the shift. The shift is never below ErrShift.
  function automatic logic signed [SERR_W-1:0] serr_round(logic signed [ErrProdW-1:0] value,
                                                          logic [LeadW:0] shift_less_one);
    logic signed [ErrProdW:0] rounded;
    rounded = (((ErrProdW + 1)'(value) >>> shift_less_one) + (ErrProdW + 1)'(1)) >>> 1;
    if (rounded > (ErrProdW + 1)'((1 <<< (SERR_W - 1)) - 1)) begin
      return SERR_W'((1 <<< (SERR_W - 1)) - 1);
    end
    if (rounded < -(ErrProdW + 1)'(1 <<< (SERR_W - 1))) begin
      return SERR_W'(1 <<< (SERR_W - 1));
    end
    return SERR_W'(rounded);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (recip_ready_q) begin
        serr_wr_q[pair].re <= serr_round(err_prod_q[pair][0], err_shift_q[0]);
        serr_wr_q[pair].im <= serr_round(err_prod_q[pair][1], err_shift_q[1]);
      end else begin
        serr_wr_q[pair] <= '0;
      end
    end
  end

  // SCALED ERROR BUFFER
  // One block deep: the sweep reads slot k less than one block after it was written.
  abt_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(serr_cplx_t) * NUM_PAIRS)
  ) u_serr_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (slot_in.valid),
      .rd_addr_i(slot_in.slot),
      .rd_data_o(serr_o),
      .wr_en_i  (err_q[3].valid),
      .wr_addr_i(err_q[3].slot),
      .wr_data_i(serr_wr_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serr_started_o <= 1'b0;
      serr_epoch_o   <= '0;
      serr_exp_o     <= '0;
    end else if (err_q[3].first) begin
      serr_started_o <= 1'b1;
      serr_epoch_o   <= err_q[3].epoch;
      serr_exp_o     <= err_exp_q[3];
    end else if (slot_in.first && restart_i) begin
      serr_started_o <= 1'b0;
    end
  end

  // ASSERTIONS
  for (genvar pair = 1; pair < NUM_PAIRS; pair++) begin : g_aligned
    `ABT_ASSERT(err_streams_aligned,
                {err_spec_i[pair].valid, err_spec_i[pair].first, err_spec_i[pair].idx} ==
                {err_spec_i[0].valid, err_spec_i[0].first, err_spec_i[0].idx})
  end

  `ABT_ASSERT_KNOWN(err_ctl_known, err_in)
  `ABT_ASSERT_IMPLY(err_data_known, err_in.valid, !$isunknown(err_spec_i))
  `ABT_ASSERT_IMPLY(sum_has_floor, stage_q[4].valid, sum_q >= SumW'(Floor))
  `ABT_ASSERT_IMPLY(serr_known, err_q[3].valid && recip_ready_q, !$isunknown(serr_wr_q))
  `ABT_COVER(power_saturated, stage_q[3].valid && inst_q == '1)


endmodule

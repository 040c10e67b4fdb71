// Spectral filter bank: TX delay line, coefficient store and the per-block MAC sweep.
`include "abt_assert.svh"

module abt_fbank
  import abt_pkg::*;
  import abt_canc_pkg::*;
  import abt_xform_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  timebase_t                  timebase_i,
    input  ctl_t                       ctl_i,
    input  xf_stream_t [NUM_PAIRS-1:0] tx_spec_i,
    output out_stream_t [NUM_PAIRS-1:0] out_spec_o,
    output sweep_t                     sweep_o,
    output coef_word_t                 coef_rd_o,
    output fdl_word_t                  fdl_rd_o,
    output fdl_exp_t                   fdl_exp_o,
    input  logic                       coef_wr_valid_i,
    input  logic       [   SLOT_W-1:0] coef_wr_slot_i,
    input  coef_word_t                 coef_wr_i
);

  // FORMATS
  localparam int unsigned StoredTaps = FDL_TAPS - 1;
  localparam int unsigned MacTaps = NUM_ECHO_PARTS;  // delays 0..7 feed the MAC lanes
  localparam int unsigned FillW = $clog2(FDL_TAPS);
  localparam int unsigned ProdW = COEF_W + SPEC_W + 2;
  localparam int unsigned ProdDrop = 8;  // LSBs dropped before alignment
  localparam int unsigned AlignW = ProdW - ProdDrop;
  localparam int unsigned HighW = AlignW - 1;  // one product above the dropped bits
  localparam int unsigned AlignMaxW = 5;
  localparam int unsigned BaseW = XF_EXP_W + 2;

  // PIPELINE STAGES (cycle after the TX spectrum slot arrives)
  localparam int unsigned StageFdl = 1;
  localparam int unsigned StageCoefRead = StageFdl + COEF_LAG - 1;
  localparam int unsigned StageMac = StageFdl + COEF_LAG;
  localparam int unsigned StageAlign = StageMac + 2;
  localparam int unsigned StageSum = StageMac + 5;
  localparam int unsigned StageOut = StageMac + 7;

  typedef spec_cplx_t [NUM_PAIRS-1:0][StoredTaps-1:0] fdl_ram_word_t;
  typedef spec_cplx_t [NUM_PAIRS-1:0][MacTaps-1:0] mac_spec_t;
  typedef logic [AlignMaxW-1:0] align_t;
  typedef logic signed [XF_EXP_W-1:0] exp_t;
  typedef logic signed [BaseW-1:0] base_t;

  // SLOT CONTROL PIPELINE
  sweep_stage_t slot_in;
  sweep_stage_t stage_q [StageOut:1];

  `ABT_STATIC_ASSERT(StageOut >= SWEEP_STAGES, "sweep stages outside the pipeline")

  // A stream is joined at its next first slot, so a reset in mid-block drops the rest of it.
  logic tx_synced_q;
  logic tx_live;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= StageOut; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[1] <= slot_in;
      for (int stage = 2; stage <= StageOut; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // ACTIVE LANES
  logic [NUM_LANES-1:0] lane_active_blk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_active_blk_q <= '0;
    end else if (slot_in.first) begin
      lane_active_blk_q <= active_lanes(ctl_i.rate, ctl_i.echo_parts);
    end
  end

  // NEWEST SPECTRUM
  // Rounded to the stored width here so that the delay line, the MAC and the update all see
  // the same value of the newest spectrum.
  spec_cplx_t [NUM_PAIRS-1:0] tx_q;
  exp_t       [NUM_PAIRS-1:0] tx_exp_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      tx_q[pair].re <= spec_round(tx_spec_i[pair].data.re);
      tx_q[pair].im <= spec_round(tx_spec_i[pair].data.im);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_exp_q <= '0;
    end else if (slot_in.first) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        tx_exp_q[pair] <= tx_spec_i[pair].exp + XF_EXP_W'(SPEC_DROP);
      end
    end
  end

  // DELAY LINE FILL
  // A restart takes effect at the next sweep start, so one sweep never mixes two fill levels.
  logic [FillW-1:0] fill_q;
  logic             restart_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q            <= '0;
      restart_pending_q <= 1'b0;
    end else begin
      if (slot_in.first) begin
        restart_pending_q <= ctl_i.pipe_restart;
      end else if (ctl_i.pipe_restart) begin
        restart_pending_q <= 1'b1;
      end

      if (slot_in.first && (restart_pending_q || ctl_i.pipe_restart)) begin
        fill_q <= '0;
      end else if (stage_q[StageFdl].last && fill_q < FillW'(StoredTaps)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // DELAY LINE RAM
  fdl_ram_word_t fdl_ram_rd;
  fdl_ram_word_t fdl_ram_wr;
  fdl_word_t     fdl_word;

  abt_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(fdl_ram_word_t))
  ) u_fdl_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (slot_in.valid),
      .rd_addr_i(slot_in.slot),
      .rd_data_o(fdl_ram_rd),
      .wr_en_i  (stage_q[StageFdl].valid),
      .wr_addr_i(stage_q[StageFdl].slot),
      .wr_data_i(fdl_ram_wr)
  );

  // Stored spectra not yet written since the last restart read as zero.
  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fdl_word[pair][0] = tx_q[pair];
      for (int delay = 1; delay < FDL_TAPS; delay++) begin
        fdl_word[pair][delay] = (FillW'(delay) <= fill_q) ? fdl_ram_rd[pair][delay-1] : '0;
      end
      for (int delay = 0; delay < StoredTaps; delay++) begin
        fdl_ram_wr[pair][delay] = fdl_word[pair][delay];
      end
    end
  end

  // BLOCK CLOCKS
  // The exponent and alignment registers load once per sweep, at one stage of its first or
  // last slot. A gated clock per stage replaces the enable multiplexer on each of their bits.
  logic clk_fdl_last;
  logic clk_fdl_first;
  logic clk_align_next;
  logic clk_mac_first;
  logic clk_align_first;

  abt_clk_gate u_gate_fdl_last (
      .clk_i    (clk_i),
      .en_i     (stage_q[StageFdl].last),
      .test_en_i(1'b0),
      .clk_o    (clk_fdl_last)
  );

  abt_clk_gate u_gate_fdl_first (
      .clk_i    (clk_i),
      .en_i     (stage_q[StageFdl].first),
      .test_en_i(1'b0),
      .clk_o    (clk_fdl_first)
  );

  abt_clk_gate u_gate_align_next (
      .clk_i    (clk_i),
      .en_i     (stage_q[StageFdl+1].first),
      .test_en_i(1'b0),
      .clk_o    (clk_align_next)
  );

  abt_clk_gate u_gate_mac_first (
      .clk_i    (clk_i),
      .en_i     (stage_q[StageMac-1].first),
      .test_en_i(1'b0),
      .clk_o    (clk_mac_first)
  );

  abt_clk_gate u_gate_align_first (
      .clk_i    (clk_i),
      .en_i     (stage_q[StageAlign-1].first),
      .test_en_i(1'b0),
      .clk_o    (clk_align_first)
  );

  // DELAY LINE EXPONENTS
  exp_t [NUM_PAIRS-1:0][StoredTaps-1:0] stored_exp_q;
  exp_t [NUM_PAIRS-1:0][  FDL_TAPS-1:0] spec_exp;

  always_ff @(posedge clk_fdl_last or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_exp_q <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        stored_exp_q[pair][0] <= tx_exp_q[pair];
        for (int delay = 1; delay < StoredTaps; delay++) begin
          stored_exp_q[pair][delay] <= stored_exp_q[pair][delay-1];
        end
      end
    end
  end

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      spec_exp[pair][0] = tx_exp_q[pair];
      for (int delay = 1; delay < FDL_TAPS; delay++) begin
        spec_exp[pair][delay] = stored_exp_q[pair][delay-1];
      end
    end
  end

  assign fdl_exp_o = spec_exp;

  // SWEEP TAPS TO THE UPDATE
  // Only registered stages leave, so no path runs through the unit from tx_spec_i.
  assign fdl_rd_o  = fdl_word;

  always_comb begin
    for (int stage = 1; stage <= SWEEP_STAGES; stage++) begin
      sweep_o[stage] = stage_q[stage];
    end
  end

  // EXPONENT ALIGNMENT
  // Computed once per block from the exponents seen with the first slot, then held in a
  // context register that takes over when the first slot reaches the alignment stage.
  exp_t   [NUM_PAIRS-1:0] max_exp_q;
  align_t [NUM_LANES-1:0] align_next_q;
  align_t [NUM_LANES-1:0] align_q;
  base_t  [NUM_PAIRS-1:0] base_next_q;
  base_t  [NUM_PAIRS-1:0] base_align_q;

  function automatic logic lane_in_use(logic [NUM_LANES-1:0] active, logic [FillW-1:0] fill,
                                       int unsigned pair, int unsigned part);
    return active[pair*NUM_PARTS+part] && (FillW'(part_delay(part)) <= fill);
  endfunction

  always_ff @(posedge clk_fdl_first or negedge rst_ni) begin
    if (!rst_ni) begin
      max_exp_q <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        exp_t largest;
        logic found;
        largest = '0;
        found   = 1'b0;
        for (int part = 0; part < NUM_PARTS; part++) begin
          if (lane_in_use(lane_active_blk_q, fill_q, pair, part)) begin
            if (!found || spec_exp[part_source(pair, part)][part_delay(part)] > largest) begin
              largest = spec_exp[part_source(pair, part)][part_delay(part)];
            end
            found = 1'b1;
          end
        end
        max_exp_q[pair] <= largest;
      end
    end
  end

  always_ff @(posedge clk_align_next or negedge rst_ni) begin
    if (!rst_ni) begin
      align_next_q <= '0;
      base_next_q  <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        base_next_q[pair] <= BaseW'(max_exp_q[pair]) + BaseW'(ProdDrop) - BaseW'(COEF_FRAC);
        for (int part = 0; part < NUM_PARTS; part++) begin
          logic signed [XF_EXP_W:0] gap;
          gap = (XF_EXP_W + 1)'(max_exp_q[pair]) -
              (XF_EXP_W + 1)'(spec_exp[part_source(pair, part)][part_delay(part)]);
          if (gap < 0) begin
            align_next_q[pair*NUM_PARTS+part] <= '0;
          end else if (gap > (XF_EXP_W + 1)'(AlignW - 1)) begin
            align_next_q[pair*NUM_PARTS+part] <= AlignMaxW'(AlignW - 1);
          end else begin
            align_next_q[pair*NUM_PARTS+part] <= AlignMaxW'(gap);
          end
        end
      end
    end
  end

  // BLOCK CONTEXTS
  logic                 coef_swept_q;
  logic                 coef_ok_read_q;
  logic                 coef_ok_align_q;
  logic [NUM_LANES-1:0] lane_active_mac_q;
  logic [NUM_LANES-1:0] lane_active_align_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_swept_q   <= 1'b0;
      coef_ok_read_q <= 1'b0;
    end else begin
      if (stage_q[StageCoefRead].last) begin
        coef_swept_q <= 1'b1;
      end
      if (stage_q[StageCoefRead].first) begin
        coef_ok_read_q <= coef_swept_q;
      end
    end
  end

  always_ff @(posedge clk_mac_first or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_active_mac_q <= '0;
    end else begin
      lane_active_mac_q <= lane_active_blk_q;
    end
  end

  always_ff @(posedge clk_align_first or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_ok_align_q     <= 1'b0;
      lane_active_align_q <= '0;
      align_q             <= '0;
      base_align_q        <= '0;
    end else begin
      lane_active_align_q <= lane_active_mac_q;
      align_q             <= align_next_q;
      base_align_q        <= base_next_q;
      coef_ok_align_q     <= coef_ok_read_q;
    end
  end

  // SPECTRUM DELAY TO THE COEFFICIENT READ
  mac_spec_t mac_spec_q[StageMac:StageFdl+1];

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int delay = 0; delay < MacTaps; delay++) begin
        mac_spec_q[StageFdl+1][pair][delay] <= fdl_word[pair][delay];
      end
    end
    for (int stage = StageFdl + 2; stage <= StageMac; stage++) begin
      mac_spec_q[stage] <= mac_spec_q[stage-1];
    end
  end

  // COEFFICIENT RAM
  coef_word_t coef_ram_rd;

  abt_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH($bits(coef_word_t))
  ) u_coef_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (stage_q[StageCoefRead].valid),
      .rd_addr_i(stage_q[StageCoefRead].slot),
      .rd_data_o(coef_ram_rd),
      .wr_en_i  (coef_wr_valid_i),
      .wr_addr_i(coef_wr_slot_i),
      .wr_data_i(coef_wr_i)
  );

  assign coef_rd_o = coef_ram_rd;

  // SPECTRUM OPERANDS
  // A spectrum feeds its own echo lane and, at delays 0 and 1, the NEXT lanes of the other
  // pairs, so its pre-adder and operand registers are kept once and clocked while any of
  // those lanes is active.
  typedef logic [NUM_LANES-1:0] lane_mask_t;

  function automatic lane_mask_t spectrum_users(int unsigned source, int unsigned delay);
    lane_mask_t users;
    users = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (part_source(pair, part) == source && part_delay(part) == delay) begin
          users[pair*NUM_PARTS+part] = 1'b1;
        end
      end
    end
    return users;
  endfunction

  logic signed [  SPEC_W:0] spec_sum_q[NUM_PAIRS][MacTaps];
  logic signed [SPEC_W-1:0] spec_im_q [NUM_PAIRS][MacTaps];
  logic signed [SPEC_W-1:0] spec_re_q [NUM_PAIRS][MacTaps];

  for (genvar source = 0; source < NUM_PAIRS; source++) begin : g_source
    for (genvar delay = 0; delay < MacTaps; delay++) begin : g_delay
      localparam lane_mask_t Users = spectrum_users(source, delay);

      spec_cplx_t               spec;
      logic                     clk_spec;
      logic signed [  SPEC_W:0] sum_q;
      logic signed [SPEC_W-1:0] im_q;
      logic signed [SPEC_W-1:0] re_q;

      assign spec = mac_spec_q[StageMac][source][delay];

      abt_clk_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (stage_q[StageMac].valid && ((lane_active_mac_q & Users) != '0)),
          .test_en_i(1'b0),
          .clk_o    (clk_spec)
      );

      // Slot 0 carries the real bins 0 and 64, so the lanes form Wr*Xr and Wi*Xi there
      // instead of a complex product.
      always_ff @(posedge clk_spec) begin
        if (stage_q[StageMac].slot == '0) begin
          sum_q <= (SPEC_W + 1)'(spec.re);
          im_q  <= spec.re;
          re_q  <= spec.im;
        end else begin
          sum_q <= (SPEC_W + 1)'(spec.re) + (SPEC_W + 1)'(spec.im);
          im_q  <= spec.im;
          re_q  <= spec.re;
        end
      end

      assign spec_sum_q[source][delay] = sum_q;
      assign spec_im_q[source][delay]  = im_q;
      assign spec_re_q[source][delay]  = re_q;
    end
  end

  // MAC LANES
  logic signed [NUM_PAIRS-1:0][NUM_PARTS-1:0][AlignW-1:0] aligned_re_q;
  logic signed [NUM_PAIRS-1:0][NUM_PARTS-1:0][AlignW-1:0] aligned_im_q;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    for (genvar part = 0; part < NUM_PARTS; part++) begin : g_lane
      localparam int unsigned Lane = pair * NUM_PARTS + part;
      localparam int unsigned Source = part_source(pair, part);
      localparam int unsigned Delay = part_delay(part);

      coef_cplx_t               coef;
      logic                     clk_lane;
      logic signed [COEF_W-1:0] coef_re_q;
      logic signed [  COEF_W:0] coef_sum_q;
      logic signed [  COEF_W:0] coef_diff_q;
      logic signed [ ProdW-2:0] prod1;
      logic signed [ ProdW-2:0] prod2;
      logic signed [ ProdW-2:0] prod3;
      logic signed [ HighW-1:0] high1_q;
      logic signed [ HighW-1:0] high2_q;
      logic signed [ HighW-1:0] high3_q;
      logic                     borrow_re_q;
      logic                     carry_im_q;
      logic signed [AlignW-1:0] prod_re;
      logic signed [AlignW-1:0] prod_im;

      assign coef = coef_ram_rd[Lane];

      // Coefficient pre-adders. In slot 0 the first product is zero, the second -Wr*Xr and
      // the third Wi*Xi, so the post-adders need no select. An inactive lane holds its
      // operands.
      abt_clk_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (stage_q[StageMac].valid && lane_active_mac_q[Lane]),
          .test_en_i(1'b0),
          .clk_o    (clk_lane)
      );

      always_ff @(posedge clk_lane) begin
        if (stage_q[StageMac].slot == '0) begin
          coef_re_q   <= '0;
          coef_sum_q  <= -(COEF_W + 1)'(coef.re);
          coef_diff_q <= (COEF_W + 1)'(coef.im);
        end else begin
          coef_re_q   <= coef.re;
          coef_sum_q  <= (COEF_W + 1)'(coef.re) + (COEF_W + 1)'(coef.im);
          coef_diff_q <= (COEF_W + 1)'(coef.im) - (COEF_W + 1)'(coef.re);
        end
      end

      // Three multipliers
      // Only the carries of the dropped low bytes are kept, because the post-adders drop
      // them anyway.
      assign prod1 = (ProdW - 1)'(coef_re_q * spec_sum_q[Source][Delay]);
      assign prod2 = (ProdW - 1)'(spec_im_q[Source][Delay] * coef_sum_q);
      assign prod3 = (ProdW - 1)'(spec_re_q[Source][Delay] * coef_diff_q);

      always_ff @(posedge clk_i) begin
        high1_q     <= prod1[ProdW-2:ProdDrop];
        high2_q     <= prod2[ProdW-2:ProdDrop];
        high3_q     <= prod3[ProdW-2:ProdDrop];
        borrow_re_q <= prod1[ProdDrop-1:0] < prod2[ProdDrop-1:0];
        carry_im_q  <= ({1'b0, prod1[ProdDrop-1:0]} + {1'b0, prod3[ProdDrop-1:0]}) >= 2 ** ProdDrop;
      end

      // Post-adders and alignment
      assign prod_re = AlignW'(high1_q) - AlignW'(high2_q) - AlignW'(borrow_re_q);
      assign prod_im = AlignW'(high1_q) + AlignW'(high3_q) + AlignW'(carry_im_q);

      always_ff @(posedge clk_i) begin
        if (lane_active_align_q[Lane]) begin
          aligned_re_q[pair][part] <= prod_re >>> align_q[Lane];
          aligned_im_q[pair][part] <= prod_im >>> align_q[Lane];
        end else begin
          aligned_re_q[pair][part] <= '0;
          aligned_im_q[pair][part] <= '0;
        end
      end
    end
  end

  // OUTPUT SPECTRA
  out_cplx_t [NUM_PAIRS-1:0] out_data;
  exp_t      [NUM_PAIRS-1:0] out_exp;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_out
    abt_fbank_out #(
        .TERMS (NUM_PARTS),
        .TERM_W(AlignW)
    ) u_out (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .term_re_i(aligned_re_q[pair]),
        .term_im_i(aligned_im_q[pair]),
        .start_i  (stage_q[StageSum].first),
        .data_ok_i(coef_ok_align_q),
        .base_i   (base_align_q[pair]),
        .slot_i   (stage_q[StageSum+1].valid),
        .data_o   (out_data[pair]),
        .exp_o    (out_exp[pair])
    );
  end

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      out_spec_o[pair]           = '0;
      out_spec_o[pair].valid     = stage_q[StageOut].valid;
      out_spec_o[pair].first     = stage_q[StageOut].first;
      out_spec_o[pair].last      = stage_q[StageOut].last;
      out_spec_o[pair].idx       = stage_q[StageOut].slot;
      out_spec_o[pair].tag.kind  = XF_OUT_IFFT;
      out_spec_o[pair].tag.pair  = PAIR_W'(pair);
      out_spec_o[pair].tag.epoch = stage_q[StageOut].epoch;
      out_spec_o[pair].exp       = out_exp[pair];
      out_spec_o[pair].data      = stage_q[StageOut].valid ? out_data[pair] : '0;
    end
  end

  // ASSERTIONS
  localparam exp_t ExpStoredMax = exp_t'((1 << (XF_EXP_W - 1)) - 1 - int'(SPEC_DROP));

  logic unused;
  assign unused = ^{timebase_i, ctl_i};

  for (genvar pair = 1; pair < NUM_PAIRS; pair++) begin : g_tx_aligned
    `ABT_ASSERT(tx_streams_aligned,
                {tx_spec_i[pair].valid, tx_spec_i[pair].first, tx_spec_i[pair].last,
                 tx_spec_i[pair].idx} == {tx_spec_i[0].valid, tx_spec_i[0].first,
                 tx_spec_i[0].last, tx_spec_i[0].idx})
    `ABT_ASSERT_IMPLY(tx_exp_stored_range, tx_spec_i[pair].valid && tx_spec_i[pair].first, $signed(
                      tx_spec_i[pair].exp) <= ExpStoredMax)
  end

  `ABT_ASSERT_IMPLY(tx_exp_stored_range0, slot_in.first, $signed(tx_spec_i[0].exp) <= ExpStoredMax)
  `ABT_ASSERT_KNOWN(tx_ctl_known, slot_in)
  `ABT_ASSERT_IMPLY(tx_data_known, slot_in.valid, !$isunknown(tx_spec_i))
  `ABT_ASSERT_KNOWN(coef_wr_valid_known, coef_wr_valid_i)
  `ABT_ASSERT_IMPLY(coef_wr_known, coef_wr_valid_i, !$isunknown({coef_wr_slot_i, coef_wr_i}))
  `ABT_ASSERT_IMPLY(out_spec_known, out_spec_o[0].valid, !$isunknown(out_spec_o))
  `ABT_ASSERT_IMPLY(fdl_rd_known, sweep_o[StageFdl].valid, !$isunknown({fdl_rd_o, fdl_exp_o}))

`ifdef ABT_ASSERTIONS_ON
  // Sweep shape: 64 consecutive slots from first to last, no slot twice.
  logic [     SLOT_W:0] slot_count_q;
  logic [NUM_SLOTS-1:0] slot_seen_q;
  logic [NUM_SLOTS-1:0] coef_pending_q;

  // A pipeline restart may cut the TX stream in the middle of a block without last, so the
  // shape is checked again from the next first slot.
  logic                 shape_synced_q;
  logic                 shape_live;

  assign shape_live = slot_in.valid && (shape_synced_q || slot_in.first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_count_q   <= '0;
      slot_seen_q    <= '0;
      shape_synced_q <= 1'b0;
    end else if (ctl_i.pipe_restart) begin
      slot_count_q   <= '0;
      slot_seen_q    <= '0;
      shape_synced_q <= 1'b0;
    end else if (shape_live) begin
      shape_synced_q <= 1'b1;
      slot_count_q <= slot_in.last ? '0 : (slot_in.first ? 1 : slot_count_q + 1'b1);
      slot_seen_q    <= slot_in.last ? '0 :
          ((slot_in.first ? '0 : slot_seen_q) | (NUM_SLOTS'(1) << slot_in.slot));
    end
  end

  `ABT_ASSERT_IMPLY(sweep_first_after_last, shape_live && slot_in.first, slot_count_q == '0)
  `ABT_ASSERT_IMPLY(sweep_continues, shape_live && !slot_in.first, slot_count_q != '0)
  `ABT_ASSERT_IMPLY(sweep_length, shape_live && slot_in.last,
                    slot_count_q == (SLOT_W + 1)'(NUM_SLOTS - 1))
  `ABT_ASSERT_IMPLY(sweep_slot_once, shape_live && !slot_in.first, !slot_seen_q[slot_in.slot])

  // Coefficient RAM: every word read once and written back once before its next read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_pending_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (coef_wr_valid_i && coef_wr_slot_i == SLOT_W'(slot)) begin
          coef_pending_q[slot] <= 1'b0;
        end else if (stage_q[StageCoefRead].valid && stage_q[StageCoefRead].slot == SLOT_W'(slot))
        begin
          coef_pending_q[slot] <= 1'b1;
        end
      end
    end
  end

  `ABT_ASSERT_IMPLY(coef_read_after_write, stage_q[StageCoefRead].valid,
                    !coef_pending_q[stage_q[StageCoefRead].slot])
  `ABT_ASSERT_IMPLY(coef_write_after_read, coef_wr_valid_i, coef_pending_q[coef_wr_slot_i])
  `ABT_ASSERT_IMPLY(coef_no_collision, coef_wr_valid_i && stage_q[StageCoefRead].valid,
                    coef_wr_slot_i != stage_q[StageCoefRead].slot)
  `ABT_ASSERT_IMPLY(fdl_no_collision, slot_in.valid && stage_q[StageFdl].valid,
                    slot_in.slot != stage_q[StageFdl].slot)
`endif

endmodule

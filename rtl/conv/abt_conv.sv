// Converter interface: DC removal, clip detection, digital AGC and the DAC path.
`include "abt_assert.svh"

module abt_conv
  import abt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Only some fields of the shared control structs are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                            timebase_i,
    input  ctl_t                                 ctl_i,
    input  logic                                 agc_average_i,
    input  cfg_t                                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_PAIRS-1:0][ADC_W-1:0] adc_data_i,
    output logic      [NUM_PAIRS-1:0][ RX_W-1:0] rx_o,
    output logic                                 rx_valid_o,
    output logic      [NUM_PAIRS-1:0]            clip_o,
    input  logic      [NUM_PAIRS-1:0][  R_W-1:0] r_i,
    input  logic                                 r_valid_i,
    output logic      [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq_o,
    output logic                                 eq_valid_o,
    input  logic      [NUM_PAIRS-1:0][DAC_W-1:0] tx_v_i,
    input  logic                                 tx_valid_i,
    output logic      [NUM_PAIRS-1:0][DAC_W-1:0] dac_data_o,
    output logic                                 conv_strobe_o,
    output logic      [NUM_PAIRS-1:0][AGC_W-1:0] agc_gain_o,
    output logic      [NUM_PAIRS-1:0][ DC_W-1:0] dc_offset_o,
    output logic      [NUM_PAIRS-1:0][  R_W-1:0] dc_fine_o,
    output logic      [NUM_PAIRS-1:0][ DC_W-1:0] dc_removed_o,     // whole and fine offset, s11.4
    input  logic                                 load_i,
    input  logic      [NUM_PAIRS-1:0][AGC_W-1:0] load_agc_gain_i,
    input  logic      [NUM_PAIRS-1:0][ DC_W-1:0] load_dc_i
);

  // DC REMOVAL FORMATS
  localparam int unsigned DC_FRAC = DC_W - ADC_W;
  localparam int unsigned DC_ACC_FRAC = 18;
  localparam int unsigned DC_ACC_W = ADC_W + DC_ACC_FRAC;
  localparam int unsigned DC_SHIFT = 12;  // time constant of 4096 symbols
  localparam int unsigned DC_SHIFT_DATA = 16;  // 65536 symbols in DATA
  localparam int unsigned DC_SHIFT_TRIM = 12;  // 4096 symbols on r in ECHO and NEXT
  localparam int unsigned TRIM_W = DC_ACC_W + 1;
  localparam int unsigned DIFF_W = ADC_W + 2;
  localparam int unsigned FINE_W = DC_W + 3;
  localparam logic signed [FINE_W-1:0] DC_FINE_BAND = 16;  // one ADC LSB in s11.4
  localparam int unsigned FINE_COUNT_W = 10;  // one fine step per 1024 symbols in DATA
  localparam logic signed [R_W-1:0] R_MAX = {1'b0, {(R_W - 1) {1'b1}}};
  localparam logic signed [R_W-1:0] R_MIN = {1'b1, {(R_W - 1) {1'b0}}};
  localparam logic signed [DC_ACC_W-1:0] DC_ACC_MAX = {1'b0, {(DC_ACC_W - 1) {1'b1}}};
  localparam logic signed [DC_ACC_W-1:0] DC_ACC_MIN = {1'b1, {(DC_ACC_W - 1) {1'b0}}};

  // AGC FORMATS
  localparam int unsigned AGC_FRAC = 9;  // u3.9
  localparam int unsigned TARGET_FRAC = 8;  // u4.8 target of the mean of |eq|
  localparam int unsigned GAIN_EXTRA = 12;
  localparam int unsigned GAIN_ACC_W = AGC_W + GAIN_EXTRA;
  localparam int unsigned GAIN_ACC_FRAC = AGC_FRAC + GAIN_EXTRA;
  localparam int unsigned AGC_SCALE_SHIFT = 6;  // eq = r * gain / 64
  localparam int unsigned PRODUCT_W = R_W + AGC_W + 1;
  localparam int unsigned EQ_SHIFT = R_FRAC + AGC_FRAC + AGC_SCALE_SHIFT - EQ_FRAC;
  localparam int unsigned AGC_ERR_W = EQ_W + 1;
  localparam int unsigned STEP_W = AGC_ERR_W + GAIN_ACC_FRAC - EQ_FRAC;
  localparam int unsigned GAIN_SUM_W = STEP_W + 1;
  localparam logic [GAIN_ACC_W-1:0] GAIN_RESET = GAIN_ACC_W'(1) << GAIN_ACC_FRAC;  // 1.0
  localparam int unsigned AVG_COUNT_W = 12;  // up to 32 blocks of 64 symbols
  localparam int unsigned AVG_SUM_W = AGC_W + AVG_COUNT_W - 1;
  localparam int unsigned AVG_SHIFT_W = $clog2(AVG_COUNT_W);
  localparam int unsigned AVG_WIDE_W = AVG_SUM_W + GAIN_EXTRA;

  `ABT_STATIC_ASSERT(
      (EQ_SHIFT > 0) && (DC_ACC_FRAC >= DC_SHIFT_DATA) && (DC_SHIFT_DATA > DC_SHIFT) && (DC_ACC_FRAC > DC_FRAC) && (STEP_W > GAIN_ACC_W) && (DC_ACC_FRAC >= R_FRAC + DC_SHIFT_TRIM),
      "converter formats are inconsistent")

  logic sym_en;
  logic dc_slow;
  logic dc_trim;
  logic dc_hold;
  logic dc_restart;
  logic master_agc;
  logic gain_restart;

  // Training restarts the estimate on AGC entry, so a slave drops what it
  // averaged in LISTEN. The partner's signal has strong low frequencies on a
  // long cable, that average wanders by several LSB, and ECHO would hold it.
  assign sym_en        = timebase_i.sym_en;
  assign dc_slow       = (ctl_i.state == ST_DATA);
  assign dc_trim       = (ctl_i.state == ST_ECHO) || (ctl_i.state == ST_NEXT);
  // The whole-LSB offset is fixed from ECHO on, so the cancellers train and run on one
  // offset. RESTORE keeps it too, where a load sets it to the captured one.
  assign dc_hold       = !(ctl_i.state inside {ST_IDLE, ST_LISTEN, ST_AGC});
  assign dc_restart    = ctl_i.pipe_restart && (ctl_i.state == ST_AGC);
  assign conv_strobe_o = sym_en;
  assign rx_valid_o    = sym_en;

  // FINE OFFSET RATE IN DATA
  // In DATA the fine offset may step only on every 1024th symbol, because the estimate
  // wanders there by several LSB on a long cable and every step lands in r.
  logic [FINE_COUNT_W-1:0] fine_count_q;
  logic                    fine_step_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_count_q <= '0;
    end else if (sym_en) begin
      fine_count_q <= dc_slow ? fine_count_q + FINE_COUNT_W'(1) : '0;
    end
  end

  assign fine_step_en = !dc_slow || (fine_count_q == '0);

  // Training starts the gain from 1.0, on entry to LISTEN and on a master's entry to AGC, so a
  // fallback does not train the new cable from the gain of the old one. A slave takes the gain
  // of its LISTEN window into AGC.
  assign master_agc    = (ctl_i.state == ST_AGC) && (ctl_i.role == ROLE_MASTER);
  assign gain_restart  = ctl_i.pipe_restart && ((ctl_i.state == ST_LISTEN) || master_agc);

  // AGC VALID PIPELINE
  logic product_valid_q;
  logic eq_valid_q;
  logic err_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      eq_valid_q      <= 1'b0;
      err_valid_q     <= 1'b0;
    end else if (sym_en) begin
      product_valid_q <= r_valid_i;
      eq_valid_q      <= product_valid_q;
      err_valid_q     <= eq_valid_q;
    end
  end

  assign eq_valid_o = eq_valid_q && sym_en;

  // AGC AVERAGE
  // The gain takes its mean in the cycle where agc_average falls. The mean is a shift by the
  // count's one set bit, so a window that a stop cuts short to a count that is not a power of
  // two keeps the last gain instead, and a fallback restarts the gain. A frozen pair loads the
  // mean as well, because a clip late in the window would otherwise leave it at one noisy sample.
  logic [AVG_COUNT_W-1:0] average_count_q;
  logic [AVG_SHIFT_W-1:0] average_shift;
  logic                   average_seen_q;
  logic                   average_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_count_q <= '0;
      average_seen_q  <= 1'b0;
    end else begin
      average_seen_q <= agc_average_i;
      if (!agc_average_i) begin
        average_count_q <= '0;
      end else if (sym_en) begin
        average_count_q <= average_count_q + AVG_COUNT_W'(1);
      end
    end
  end

  always_comb begin
    average_shift = '0;
    for (int b = 0; b < AVG_COUNT_W; b++) begin
      if (average_count_q[b]) begin
        average_shift = AVG_SHIFT_W'(b);
      end
    end
  end

  assign average_ready = average_seen_q && !agc_average_i && (average_count_q != '0) &&
      ((average_count_q & (average_count_q - AVG_COUNT_W'(1))) == '0);

  // PER-PAIR PATHS
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair

    logic signed [     ADC_W-1:0] adc_q;
    logic                         rail_q;
    logic signed [  DC_ACC_W-1:0] dc_acc_q;
    logic signed [  DC_ACC_W-1:0] dc_acc_d;
    logic signed [  DC_ACC_W-1:0] dc_leak;
    logic signed [  DC_ACC_W-1:0] dc_in;
    logic signed [    TRIM_W-1:0] dc_trim_in;
    logic signed [    TRIM_W-1:0] dc_trim_sum;
    logic signed [  DC_ACC_W-1:0] dc_trim_d;
    logic signed [    FINE_W-1:0] dc_band;
    logic signed [    DIFF_W-1:0] dc_round;
    logic signed [    DIFF_W-1:0] dc_applied_q;  // whole-LSB offset removed from rx
    logic signed [      DC_W-1:0] dc_nearest;
    logic signed [    FINE_W-1:0] dc_fine;  // estimate less both removed offsets
    logic signed [       R_W-1:0] dc_fine_q;
    logic signed [    DIFF_W-1:0] diff;
    logic signed [      RX_W-1:0] rx_q;
    logic                         clip_q;
    logic signed [ PRODUCT_W-1:0] product_q;
    logic signed [ PRODUCT_W-1:0] product_rounded;
    logic signed [   EQ_IN_W-1:0] eq_q;
    logic signed [ AGC_ERR_W-1:0] err_q;
    logic signed [ AGC_ERR_W-1:0] err_d;
    logic        [GAIN_ACC_W-1:0] gain_acc_q;
    logic signed [    STEP_W-1:0] step;
    logic signed [GAIN_SUM_W-1:0] gain_sum;
    logic        [     DAC_W-1:0] dac_q;
    logic                         agc_enable;
    logic                         trim_enable;
    logic        [ AVG_SUM_W-1:0] average_sum_q;
    logic        [AVG_WIDE_W-1:0] average_wide;
    logic        [GAIN_ACC_W-1:0] average_gain;
    logic                         settle;

    // ADC sample and rail detection
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        adc_q  <= '0;
        rail_q <= 1'b0;
      end else if (sym_en) begin
        adc_q <= adc_data_i[p];
        rail_q <= (adc_data_i[p] == {1'b0, {(ADC_W - 1) {1'b1}}})
               || (adc_data_i[p] == {1'b1, {(ADC_W - 1) {1'b0}}});
      end
    end

    // Leaky integrator, written as one three-input add to close in a cycle. In DATA it is
    // 16 times slower, because the wander of the estimate stays in r. With 4096 symbols it
    // cost about 8 dB of cancellation on the 10 m channel.
    assign dc_leak = dc_slow ? (dc_acc_q >>> DC_SHIFT_DATA) : (dc_acc_q >>> DC_SHIFT);
    assign dc_in   = dc_slow ? (DC_ACC_W'(adc_q) <<< (DC_ACC_FRAC - DC_SHIFT_DATA))
                             : (DC_ACC_W'(adc_q) <<< (DC_ACC_FRAC - DC_SHIFT));
    assign dc_acc_d = dc_acc_q - dc_leak + dc_in;

    // Trim on the cancelled signal in ECHO and NEXT. The estimate formed in AGC on the local
    // echo is off by up to about 3 LSB, and that offset would stay in the canceller error.
    // Once the echo is cancelled the mean of r is the offset left over, so the estimate
    // integrates r. The loop closes through the fine offset within a few cycles.
    assign dc_trim_in = TRIM_W'($signed(r_i[p])) <<< (DC_ACC_FRAC - R_FRAC - DC_SHIFT_TRIM);
    assign dc_trim_sum = TRIM_W'(dc_acc_q) + dc_trim_in;
    assign trim_enable = dc_trim && r_valid_i && !ctl_i.freeze[p];
    assign dc_trim_d = (dc_trim_sum > TRIM_W'(DC_ACC_MAX)) ? DC_ACC_MAX :
        (dc_trim_sum < TRIM_W'(DC_ACC_MIN)) ? DC_ACC_MIN : DC_ACC_W'(dc_trim_sum);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dc_acc_q <= '0;
      end else if (load_i) begin
        dc_acc_q <= DC_ACC_W'($signed(load_dc_i[p])) <<< (DC_ACC_FRAC - DC_FRAC);
      end else if (dc_restart) begin
        dc_acc_q <= '0;
      end else if (sym_en && trim_enable) begin
        dc_acc_q <= dc_trim_d;
      end else if (sym_en && ctl_i.dc_adapt) begin
        dc_acc_q <= dc_acc_d;
      end
    end

    // Offset removal and saturation
    assign dc_round = DIFF_W'((dc_acc_q + DC_ACC_W'(1 << (DC_ACC_FRAC - 1))) >>> DC_ACC_FRAC);

    // A whole-LSB step of the offset removed from rx lands in r, where the canceller never
    // sees it, and so does the wander of the estimate. From ECHO on the whole-LSB offset is
    // held at its value on entry. The canceller sum removes a fine offset from r, which steps
    // by 1/16 LSB towards the rest of the estimate. In ECHO and NEXT it follows the trimmed
    // estimate closely, and after NEXT it moves only while the estimate lies more than one
    // LSB away, in DATA at most once per 1024 symbols.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dc_applied_q <= '0;
      end else if (load_i) begin
        dc_applied_q <= DIFF_W'($signed(load_dc_i[p]) >>> DC_FRAC);
      end else if (sym_en && !dc_hold) begin
        dc_applied_q <= dc_round;
      end
    end

    assign dc_nearest = DC_W'((dc_acc_q + DC_ACC_W'(1 << (DC_ACC_FRAC - DC_FRAC - 1)))
                              >>> (DC_ACC_FRAC - DC_FRAC));
    assign dc_fine = FINE_W'(dc_nearest) - (FINE_W'(dc_applied_q) <<< DC_FRAC) - FINE_W'(dc_fine_q);
    assign dc_band = dc_trim ? '0 : DC_FINE_BAND;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dc_fine_q <= '0;
      end else if (load_i) begin
        dc_fine_q <= R_W'(load_dc_i[p][DC_FRAC-1:0]);
      end else if (sym_en) begin
        if (!dc_hold) begin
          dc_fine_q <= '0;
        end else if (fine_step_en && (dc_fine > dc_band) && (dc_fine_q != R_MAX)) begin
          dc_fine_q <= dc_fine_q + R_W'(1);
        end else if (fine_step_en && (dc_fine < -dc_band) && (dc_fine_q != R_MIN)) begin
          dc_fine_q <= dc_fine_q - R_W'(1);
        end
      end
    end

    assign dc_fine_o[p] = dc_fine_q;
    assign diff         = DIFF_W'(adc_q) - (dc_hold ? dc_applied_q : dc_round);

    // Offset removed from r, for the snapshot
    logic signed [FINE_W-1:0] dc_removed;

    assign dc_removed = (FINE_W'(dc_applied_q) <<< DC_FRAC) + FINE_W'(dc_fine_q);
    assign dc_removed_o[p] = (dc_removed > FINE_W'(R_MAX)) ? DC_W'(R_MAX) :
        (dc_removed < FINE_W'(R_MIN)) ? DC_W'(R_MIN) : DC_W'(dc_removed);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_q   <= '0;
        clip_q <= 1'b0;
      end else if (sym_en) begin
        if (diff > DIFF_W'(2 ** (RX_W - 1) - 1)) begin
          rx_q <= {1'b0, {(RX_W - 1) {1'b1}}};
        end else if (diff < -DIFF_W'(2 ** (RX_W - 1))) begin
          rx_q <= {1'b1, {(RX_W - 1) {1'b0}}};
        end else begin
          rx_q <= RX_W'(diff);
        end
        clip_q <= rail_q;
      end
    end

    assign rx_o[p]        = rx_q;
    assign clip_o[p]      = clip_q;
    assign dc_offset_o[p] = dc_acc_q[DC_ACC_W-1-:DC_W];

    // AGC gain product
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        product_q <= '0;
      end else if (sym_en) begin
        product_q <= $signed(r_i[p]) * $signed({1'b0, gain_acc_q[GAIN_ACC_W-1-:AGC_W]});
      end
    end

    // Round half up and saturate to s5.11
    assign product_rounded = (product_q + PRODUCT_W'(1 << (EQ_SHIFT - 1))) >>> EQ_SHIFT;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        eq_q <= '0;
      end else if (sym_en) begin
        if (product_rounded > PRODUCT_W'(2 ** (EQ_IN_W - 1) - 1)) begin
          eq_q <= {1'b0, {(EQ_IN_W - 1) {1'b1}}};
        end else if (product_rounded < -PRODUCT_W'(2 ** (EQ_IN_W - 1))) begin
          eq_q <= {1'b1, {(EQ_IN_W - 1) {1'b0}}};
        end else begin
          eq_q <= EQ_IN_W'(product_rounded);
        end
      end
    end

    assign eq_o[p] = eq_q;

    // Magnitude error against the target, in eq units
    assign err_d = eq_q[EQ_IN_W-1]
                 ? AGC_ERR_W'({cfg_i.agc_target, (EQ_FRAC - TARGET_FRAC)'(0)}) + AGC_ERR_W'(eq_q)
                 : AGC_ERR_W'({cfg_i.agc_target, (EQ_FRAC - TARGET_FRAC)'(0)}) - AGC_ERR_W'(eq_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_q <= '0;
      end else if (sym_en) begin
        err_q <= err_d;
      end
    end

    // Gain average over the end of the AGC window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        average_sum_q <= '0;
      end else if (!agc_average_i) begin
        average_sum_q <= '0;
      end else if (sym_en) begin
        average_sum_q <= average_sum_q + AVG_SUM_W'(gain_acc_q[GAIN_ACC_W-1-:AGC_W]);
      end
    end

    assign average_wide = AVG_WIDE_W'(average_sum_q) << (AVG_SHIFT_W'(GAIN_EXTRA) - average_shift);
    assign average_gain = (average_wide > AVG_WIDE_W'(2 ** GAIN_ACC_W - 1)) ? '1
                                                                          : GAIN_ACC_W'(average_wide);
    assign settle = average_ready;

    // Gain update
    assign agc_enable = ctl_i.agc_adapt && !ctl_i.freeze[p];
    assign step = (STEP_W'(err_q) <<< (GAIN_ACC_FRAC - EQ_FRAC)) >>> ctl_i.mu_agc;
    assign gain_sum = $signed(GAIN_SUM_W'(gain_acc_q)) + GAIN_SUM_W'(step);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gain_acc_q <= GAIN_RESET;
      end else if (load_i) begin
        gain_acc_q <= {load_agc_gain_i[p], GAIN_EXTRA'(0)};
      end else if (gain_restart) begin
        gain_acc_q <= GAIN_RESET;
      end else if (settle) begin
        gain_acc_q <= average_gain;
      end else if (sym_en && err_valid_q && agc_enable) begin
        if (gain_sum < 0) begin
          gain_acc_q <= '0;
        end else if (gain_sum > GAIN_SUM_W'(2 ** GAIN_ACC_W - 1)) begin
          gain_acc_q <= '1;
        end else begin
          gain_acc_q <= GAIN_ACC_W'(gain_sum);
        end
      end
    end

    assign agc_gain_o[p] = gain_acc_q[GAIN_ACC_W-1-:AGC_W];

    // DAC code
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dac_q <= '0;
      end else if (sym_en) begin
        dac_q <= (tx_valid_i && !ctl_i.tx_silent) ? tx_v_i[p] : '0;
      end
    end

    assign dac_data_o[p] = dac_q;

    // ASSERTIONS
`ifdef ABT_ASSERTIONS_ON
    // Registered copies stand in for $past and $stable, which Verilator 5.052 misjudged in
    // this module.
    logic                         dc_may_change_q;
    logic                         gain_may_change_q;
    logic                         load_seen_q;
    logic signed [  DC_ACC_W-1:0] dc_acc_seen_q;
    logic        [GAIN_ACC_W-1:0] gain_acc_seen_q;
    logic        [     AGC_W-1:0] load_gain_seen_q;
    logic        [      DC_W-1:0] load_dc_seen_q;

    always_ff @(posedge clk_i) begin
      dc_may_change_q   <= load_i || dc_restart || (sym_en && (ctl_i.dc_adapt || trim_enable));
      gain_may_change_q <= load_i || gain_restart || settle || (sym_en && agc_enable);
      load_seen_q       <= load_i;
      dc_acc_seen_q     <= dc_acc_q;
      gain_acc_seen_q   <= gain_acc_q;
      load_gain_seen_q  <= load_agc_gain_i[p];
      load_dc_seen_q    <= load_dc_i[p];
    end

    `ABT_ASSERT(dc_hold_a, dc_may_change_q || (dc_acc_q == dc_acc_seen_q))
    `ABT_ASSERT(gain_hold_a, gain_may_change_q || (gain_acc_q == gain_acc_seen_q))
    `ABT_ASSERT_IMPLY(load_a, load_seen_q,
                      (agc_gain_o[p] == load_gain_seen_q) && (dc_offset_o[p] == load_dc_seen_q))
`endif
    `ABT_ASSERT_NEXT(dac_silent_a, sym_en && ctl_i.tx_silent, dac_data_o[p] == '0)
    `ABT_COVER(clip_c, clip_q)
    `ABT_COVER(gain_floor_c, agc_enable && (gain_acc_q == '0))
    `ABT_COVER(frozen_settle_c, settle && ctl_i.freeze[p])

  end : gen_pair

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(r_on_symbol_a, r_valid_i, sym_en)
  `ABT_ASSERT_IMPLY(average_count_a, agc_average_i && sym_en, average_count_q != '1)
  `ABT_ASSERT_IMPLY(average_in_window_a, agc_average_i, ctl_i.agc_adapt)
  `ABT_COVER(settle_c, average_ready)
  `ABT_ASSERT_IMPLY(tx_on_symbol_a, tx_valid_i, sym_en)
  `ABT_ASSERT_KNOWN(rx_known_a, rx_o)
  `ABT_ASSERT_KNOWN(eq_known_a, eq_o)
  `ABT_ASSERT_KNOWN(dac_known_a, dac_data_o)
  `ABT_ASSERT_KNOWN(clip_known_a, clip_o)

endmodule

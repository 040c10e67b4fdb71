// Output adder tree and block-floating rounding of one receive pair of the filter bank.
`include "abt_assert.svh"

module abt_fbank_out
  import abt_pkg::*;
  import abt_xform_pkg::*;
#(
    parameter int unsigned TERMS  = NUM_PARTS,
    parameter int unsigned TERM_W = 28
) (
    input logic clk_i,
    input logic rst_ni,
    input logic signed [TERMS-1:0][TERM_W-1:0] term_re_i,
    input logic signed [TERMS-1:0][TERM_W-1:0] term_im_i,
    input logic start_i,  // first slot enters the sum register
    input logic data_ok_i,  // with start_i: coefficients are valid
    input logic signed [XF_EXP_W+1:0] base_i,  // with start_i: exponent of the sum LSB
    input logic slot_i,  // a slot is in the sum register
    output out_cplx_t data_o,
    output logic signed [XF_EXP_W-1:0] exp_o
);

  // FORMATS
  localparam int unsigned SumW = TERM_W + 4;  // holds the sum of up to 16 terms
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ShiftMax = 16;
  localparam int unsigned ShiftDefault = 8;  // used when the previous block had no data
  localparam int unsigned PeakTarget = OUT_SPEC_W - 1;  // output width of the predicted peak, one bit spare
  localparam int unsigned WidthW = $clog2(SumW + 1);
  localparam int unsigned BaseW = XF_EXP_W + 2;
  localparam int unsigned CalcW = BaseW + 2;
  localparam int unsigned MagW = SumW - 1;
  localparam int unsigned LevelMant = 3;  // bits below the leading one in a block's log peak
  localparam int unsigned LevelAvg = 4;  // the level moves by 2^-4 of each step
  localparam int unsigned LevelMargin = 26;  // eighths of a bit from the level to half scale
  localparam int unsigned LogW = CalcW + LevelMant;  // log peak in eighths of a bit
  localparam int unsigned LevelW = LogW + LevelAvg;
  localparam int unsigned Level1 = (TERMS + 1) / 2;

  `ABT_STATIC_ASSERT(TERMS <= 16 && Level1 == 7, "adder tree is laid out for 13 or 14 terms")

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [TERM_W:0] half_t;

  // ADDER TREE
  half_t [Level1-1:0] level1_re_q;
  half_t [Level1-1:0] level1_im_q;
  sum_t  [       2:0] level2_re_q;
  sum_t  [       2:0] level2_im_q;
  sum_t               sum_re_q;
  sum_t               sum_im_q;

  // Selecting from a packed array drops its sign, so every term goes through $signed.
  function automatic half_t pair_sum(logic [TERMS-1:0][TERM_W-1:0] terms, int unsigned index);
    half_t total;
    total = half_t'($signed(terms[2*index]));
    if (2 * index + 1 < TERMS) begin
      total = total + half_t'($signed(terms[2*index+1]));
    end
    return total;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Level1; index++) begin
      level1_re_q[index] <= pair_sum(term_re_i, index);
      level1_im_q[index] <= pair_sum(term_im_i, index);
    end

    level2_re_q[0] <= sum_t'(level1_re_q[0]) + sum_t'(level1_re_q[1]);
    level2_re_q[1] <= sum_t'(level1_re_q[2]) + sum_t'(level1_re_q[3]);
    level2_re_q[2] <= sum_t'(level1_re_q[4]) + sum_t'(level1_re_q[5]) + sum_t'(level1_re_q[6]);
    level2_im_q[0] <= sum_t'(level1_im_q[0]) + sum_t'(level1_im_q[1]);
    level2_im_q[1] <= sum_t'(level1_im_q[2]) + sum_t'(level1_im_q[3]);
    level2_im_q[2] <= sum_t'(level1_im_q[4]) + sum_t'(level1_im_q[5]) + sum_t'(level1_im_q[6]);

    sum_re_q <= level2_re_q[0] + level2_re_q[1] + level2_re_q[2];
    sum_im_q <= level2_im_q[0] + level2_im_q[1] + level2_im_q[2];
  end

  // PEAK OF THE BLOCK
  // A bit of sign_change is set where a sum differs from the bit above it, so the highest set
  // bit of the OR over the block gives the width of the largest sum.
  logic [SumW-2:0] peak_bits_q;
  logic [SumW-2:0] peak_bits;
  logic            peak_seen_q;
  logic            peak_seen;
  logic            data_ok_q;
  logic [SumW-2:0] sign_change;

  assign sign_change = sum_re_q[SumW-2:0] ^ sum_re_q[SumW-1:1] |
                       sum_im_q[SumW-2:0] ^ sum_im_q[SumW-1:1];
  assign peak_bits = peak_bits_q | ((slot_i && data_ok_q) ? sign_change : '0);
  assign peak_seen = peak_seen_q || (slot_i && data_ok_q);

  function automatic logic [WidthW-1:0] peak_width(logic [SumW-2:0] bits);
    logic [WidthW-1:0] width;
    width = WidthW'(1);
    for (int bit_index = 0; bit_index < SumW - 1; bit_index++) begin
      if (bits[bit_index]) begin
        width = WidthW'(bit_index + 2);
      end
    end
    return width;
  endfunction

  // Largest magnitude of the block, v or ~v as for the width. The three compares run side by
  // side so that the path from the sum register holds one compare. The register keeps the
  // previous block's peak into the cycle after the start, where the level takes it, and
  // restarts from the first slot of the new block there.
  logic [MagW-1:0] mag_re;
  logic [MagW-1:0] mag_im;
  logic [MagW-1:0] peak_mag_q;
  logic [MagW-1:0] peak_mag;
  logic [MagW-1:0] peak_held;
  logic            fold_q;

  assign mag_re = sum_re_q[MagW-1:0] ^ {MagW{sum_re_q[SumW-1]}};
  assign mag_im = sum_im_q[MagW-1:0] ^ {MagW{sum_im_q[SumW-1]}};
  assign peak_held = fold_q ? '0 : peak_mag_q;

  always_comb begin
    logic re_over_peak;
    logic im_over_peak;
    logic re_over_im;
    re_over_peak = mag_re > peak_held;
    im_over_peak = mag_im > peak_held;
    re_over_im = mag_re > mag_im;
    peak_mag = peak_held;
    if (slot_i && data_ok_q) begin
      if (re_over_peak && re_over_im) begin
        peak_mag = mag_re;
      end else if (im_over_peak && !re_over_im) begin
        peak_mag = mag_im;
      end
    end
  end

  // SLOW LEVEL
  // The level follows log2 of each block's peak and is folded in the cycle after the next
  // block starts, so the shift of a block sees the level up to two blocks before it. A block
  // whose sums are all zero leaves it as it is, so that the first block after a silent TX is
  // sized by the level from before the silence.
  logic signed [BaseW-1:0] last_base_q;
  logic last_valid_q;
  logic signed [LevelW-1:0] level_q;
  logic level_valid_q;

  function automatic logic signed [LogW-1:0] log_peak(logic [MagW-1:0] magnitude,
                                                      logic signed [BaseW-1:0] base);
    logic signed [CalcW-1:0] lead;
    logic [LevelMant-1:0] mantissa;
    lead = '0;
    mantissa = '0;
    for (int bit_index = 0; bit_index < MagW; bit_index++) begin
      if (magnitude[bit_index]) begin
        lead = CalcW'(bit_index);
        mantissa = LevelMant'({magnitude, LevelMant'(0)} >> bit_index);
      end
    end
    return ((LogW'(lead) + LogW'(base)) <<< LevelMant) + LogW'(mantissa);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q       <= '0;
      level_valid_q <= 1'b0;
    end else if (start_i && !peak_seen) begin
      level_valid_q <= 1'b0;
    end else if (fold_q && last_valid_q && peak_mag_q != '0) begin
      logic signed [LevelW-1:0] step;
      step = LevelW'(log_peak(peak_mag_q, last_base_q)) <<< LevelAvg;
      level_q       <= level_valid_q ? level_q + ((step - level_q) >>> LevelAvg) : step;
      level_valid_q <= 1'b1;
    end
  end

  // SHIFT PREDICTION
  // The shift of a block is chosen when its first slot enters the sum register, from the
  // peak of the block before it and the slow level. The previous block's last slot may
  // still be in the sum register then, and its bits are taken directly.
  logic        [ShiftW-1:0] shift_q;
  logic signed [ BaseW-1:0] base_q;
  logic        [ShiftW-1:0] shift_next;

  always_comb begin
    logic signed [CalcW-1:0] wanted;
    logic signed [CalcW-1:0] from_level;
    logic signed [LevelW-1:0] raised;
    wanted = CalcW'(peak_width(peak_bits)) + CalcW'(base_q) - CalcW'(base_i) - CalcW'(PeakTarget);
    raised = level_q + LevelW'(LevelMargin << LevelAvg);
    from_level = CalcW'(raised >>> (LevelMant + LevelAvg)) - CalcW'(base_i) - CalcW'(PeakTarget - 1);
    if (level_valid_q && from_level > wanted) begin
      wanted = from_level;
    end
    if (!peak_seen) begin
      shift_next = ShiftW'(ShiftDefault);
    end else if (wanted < 0) begin
      shift_next = '0;
    end else if (wanted > CalcW'(ShiftMax)) begin
      shift_next = ShiftW'(ShiftMax);
    end else begin
      shift_next = ShiftW'(wanted);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_bits_q  <= '0;
      peak_seen_q  <= 1'b0;
      peak_mag_q   <= '0;
      shift_q      <= ShiftW'(ShiftDefault);
      base_q       <= '0;
      data_ok_q    <= 1'b0;
      last_base_q  <= '0;
      last_valid_q <= 1'b0;
      fold_q       <= 1'b0;
    end else begin
      fold_q <= start_i;
      if (start_i) begin
        peak_bits_q  <= '0;
        peak_seen_q  <= 1'b0;
        shift_q      <= shift_next;
        base_q       <= base_i;
        data_ok_q    <= data_ok_i;
        last_base_q  <= base_q;
        last_valid_q <= peak_seen;
      end else begin
        peak_bits_q <= peak_bits;
        peak_seen_q <= peak_seen;
      end
      peak_mag_q <= peak_mag;
    end
  end

  // ROUNDING
  // Half up for any shift: floor((floor(2 sum / 2^s) + 1) / 2), then saturation to
  // +-OUT_SPEC_LIMIT.
  localparam int unsigned WideW = SumW + 2;
  localparam logic signed [WideW-1:0] WideMax = WideW'(2 * OUT_SPEC_LIMIT);
  localparam logic signed [WideW-1:0] WideMin = -WideW'(2 * OUT_SPEC_LIMIT + 1);
  localparam logic signed [OUT_SPEC_W-1:0] OutMax = OUT_SPEC_W'(OUT_SPEC_LIMIT);

  function automatic logic signed [OUT_SPEC_W-1:0] out_round(sum_t value, logic [ShiftW-1:0] shift);
    logic signed [WideW-1:0] doubled;
    doubled = (WideW'(value) <<< 1) >>> shift;
    if (doubled > WideMax) begin
      return OutMax;
    end
    if (doubled < WideMin) begin
      return -OutMax;
    end
    doubled = doubled + WideW'(1);
    return OUT_SPEC_W'(doubled >>> 1);
  endfunction

  // OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_o <= '0;
    end else if (slot_i && data_ok_q) begin
      data_o.re <= out_round(sum_re_q, shift_q);
      data_o.im <= out_round(sum_im_q, shift_q);
    end else begin
      data_o <= '0;
    end
  end

  logic signed [BaseW-1:0] exp_wide;

  assign exp_wide = base_q + BaseW'(shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_o <= '0;
    end else if (slot_i) begin
      exp_o <= exp_wide[XF_EXP_W-1:0];
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(control_known, {start_i, slot_i})
  `ABT_ASSERT_IMPLY(base_known, start_i, !$isunknown({base_i, data_ok_i}))
  `ABT_ASSERT_IMPLY(shift_in_range, slot_i, shift_q <= ShiftW'(ShiftMax))
  `ABT_ASSERT_IMPLY(exp_in_range, slot_i && data_ok_q,
                    exp_wide == BaseW'(signed'(exp_wide[XF_EXP_W-1:0])))
  `ABT_ASSERT_IMPLY(sum_known, slot_i && data_ok_q, !$isunknown({sum_re_q, sum_im_q}))

endmodule

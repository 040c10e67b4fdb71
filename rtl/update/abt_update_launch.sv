// Constraint launch of the coefficient update: peak measure, launch scale and the IFFT tap.
`include "abt_assert.svh"

module abt_update_launch
  import abt_pkg::*;
  import abt_canc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input sweep_stage_t tap_i,  // sweep slot at the coefficient read
    input coef_cplx_t launch_coef_i,  // launch lane of the coefficient read
    input logic coef_wr_valid_i,
    input coef_word_t coef_wr_i,
    input logic [$clog2(NUM_LANES)-1:0] candidate_i,  // next lane of the round robin
    input logic candidate_valid_i,
    input logic launch_i,  // this sweep launches
    input logic [$clog2(NUM_LANES)-1:0] launch_lane_i,
    input logic [PAIR_W-1:0] launch_pair_i,
    input logic [PART_W-1:0] launch_part_i,
    input logic [TAG_EPOCH_W-1:0] launch_epoch_i,
    output xf_stream_t con_o
);

  localparam int unsigned LaneW = $clog2(NUM_LANES);
  localparam int unsigned ConDrop = COEF_W - XF_W;
  localparam int signed ConExp = int'(ConDrop) - int'(COEF_FRAC);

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
  assign measure_lane = measure_first_q ? candidate_i : peak_lane_q;

  assign measure_coef = lane_coef(coef_wr_i, measure_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measure_first_q <= 1'b0;
      peak_lane_q     <= '0;
      peak_bits_q     <= '0;
      peak_valid_q    <= 1'b0;
    end else begin
      measure_first_q <= tap_i.valid && tap_i.first;
      if (coef_wr_valid_i && measure_first_q) begin
        peak_lane_q  <= candidate_i;
        peak_valid_q <= candidate_valid_i;
        peak_bits_q  <= magnitude_bits(measure_coef.re) | magnitude_bits(measure_coef.im);
      end else if (coef_wr_valid_i) begin
        peak_bits_q <= peak_bits_all;
      end
    end
  end

  // At 5G the last word of the measuring sweep is still being written when the launch starts,
  // so it joins the peak here.
  always_comb begin
    peak_bits_all = peak_bits_q;
    if (coef_wr_valid_i && !measure_first_q) begin
      peak_bits_all = peak_bits_q | magnitude_bits(measure_coef.re) |
          magnitude_bits(measure_coef.im);
    end
  end

  always_comb begin
    con_shift_now = con_shift_q;
    if (tap_i.first) begin
      con_shift_now = (peak_valid_q && peak_lane_q == launch_lane_i) ? con_shift_of(peak_bits_all) :
          '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      con_shift_q <= '0;
    end else if (tap_i.valid && tap_i.first) begin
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

  assign launch_coef = launch_coef_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      con_o <= '0;
    end else begin
      con_o.valid <= launch_i && tap_i.valid;
      con_o.first <= launch_i && tap_i.first;
      con_o.last <= launch_i && tap_i.last;
      con_o.idx <= tap_i.slot;
      con_o.exp <= XF_EXP_W'(ConExp - int'(con_shift_now) + CON_EXP_BIAS);
      con_o.tag <= '{
          kind: XF_CON_IFFT,
          pair: launch_pair_i,
          part: launch_part_i,
          epoch: launch_epoch_i
      };
      if (launch_i && tap_i.valid) begin
        con_o.data.re <= con_round(launch_coef.re, con_shift_now);
        con_o.data.im <= con_round(launch_coef.im, con_shift_now);
      end else begin
        con_o.data <= '0;
      end
    end
  end

  logic unused;
  assign unused = ^{tap_i.epoch};

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(con_out_known, con_o.valid, !$isunknown(con_o))
  `ABT_ASSERT_IMPLY(con_launch_in_range, launch_i && tap_i.valid, ((magnitude_bits(launch_coef.re
                    ) | magnitude_bits(launch_coef.im
                    )) >> (XF_W - 2 + ConDrop - int'(con_shift_now))) == '0 || con_shift_now == '0)

endmodule

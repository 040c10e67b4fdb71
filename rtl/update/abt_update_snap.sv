// Capture tap and restore merge of the coefficient sweep.
`include "abt_assert.svh"

module abt_update_snap
  import abt_pkg::*;
  import abt_canc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input snap_job_t snap_job_i,
    input logic [NUM_LANES-1:0] active_i,
    input logic restart_i,
    input logic abort_i,  // restore load stopped, its jobs are dropped
    input logic sweep_first_i,  // first TX slot of a sweep
    input logic res_valid_i,  // sweep slot at the restore stage
    input logic res_first_i,
    input logic [SLOT_W-1:0] res_slot_i,
    input logic tap_valid_i,  // sweep slot at the coefficient read
    input logic tap_first_i,
    input logic tap_last_i,
    input logic [SLOT_W-1:0] tap_slot_i,
    input coef_word_t coef_rd_i,
    input logic [$clog2(NUM_LANES)-1:0] launch_lane_i,  // constraint launch at the tap
    input xf_stream_t [NUM_RES_STREAMS-1:0] res_i,
    output xf_stream_t cap_o,
    output xf_stream_t cap_fft_o,
    output logic [NUM_LANES-1:0] restore_o,
    output coef_cplx_t [NUM_RES_STREAMS-1:0] restore_coef_o,
    output coef_cplx_t tap_coef_o  // stream 0 or the constraint launch
);

  localparam int unsigned LaneW = $clog2(NUM_LANES);
  localparam int unsigned StreamW = $clog2(NUM_RES_STREAMS);
  localparam int unsigned GroupW = LaneW - StreamW;
  localparam int unsigned WidthW = $clog2(COEF_W + 1);
  localparam int unsigned SignW = COEF_W - 1;
  localparam int signed CapExpBase = CON_EXP_BIAS - int'(COEF_FRAC) - XF_W;

  `ABT_STATIC_ASSERT(NUM_LANES % NUM_RES_STREAMS == 0, "restore groups are whole")

  function automatic logic [LaneW-1:0] lane_of(logic [PAIR_W-1:0] pair, logic [PART_W-1:0] part);
    return LaneW'(pair) * LaneW'(NUM_PARTS) + LaneW'(part);
  endfunction

  function automatic logic [SignW-1:0] sign_changes(coef_cplx_t value);
    return (value.re[COEF_W-2:0] ^ value.re[COEF_W-1:1]) |
        (value.im[COEF_W-2:0] ^ value.im[COEF_W-1:1]);
  endfunction

  // Smallest width that holds every component whose sign changes are ORed in changes.
  function automatic logic [WidthW-1:0] width_of(logic [SignW-1:0] changes);
    width_of = WidthW'(1);
    for (int bit_index = 0; bit_index < SignW; bit_index++) begin
      if (changes[bit_index]) begin
        width_of = WidthW'(bit_index + 2);
      end
    end
  endfunction

  // round(value * 2^(16 - width)), half up, saturated to the stream word
  function automatic logic signed [XF_W-1:0] cap_scale(logic signed [COEF_W-1:0] value,
                                                       logic [WidthW-1:0] width);
    localparam int unsigned WideW = COEF_W + XF_W + 1;
    logic signed [WideW-1:0] wide;
    wide = (WideW'(value) <<< XF_W) + (WideW'(1) <<< (width - 1'b1));
    wide = wide >>> width;
    if (wide > WideW'((1 <<< (XF_W - 1)) - 1)) begin
      return XF_W'((1 <<< (XF_W - 1)) - 1);
    end
    if (wide < -WideW'(1 <<< (XF_W - 1))) begin
      return XF_W'(1 <<< (XF_W - 1));
    end
    return XF_W'(wide);
  endfunction

  // round(data * 2^(exp - CON_EXP_BIAS + COEF_FRAC)), half up, saturated to the coefficient
  function automatic logic signed [COEF_W-1:0] res_scale(logic signed [XF_W-1:0] data,
                                                         logic signed [XF_EXP_W-1:0] exponent);
    logic signed [XF_W:0] narrow;
    logic                 over;
    int signed            left;
    left = int'(exponent) + int'(COEF_FRAC) - CON_EXP_BIAS;

    // Only a right shift rounds. It rounds half up with an increment between two shifts of the
    // data word, which is shorter than a wide add of the half LSB, and it never saturates.
    if (left < 0) begin
      narrow = (((XF_W + 1)'(data) >>> (-left - 1)) + (XF_W + 1)'(1)) >>> 1;
      return COEF_W'(narrow);
    end

    // A left shift saturates when a data bit that differs from the sign would reach the sign
    // bit of the coefficient. That test reads the data, not the shifted word, so it runs
    // beside the shifter.
    over = 1'b0;
    for (int bit_index = 0; bit_index < XF_W - 1; bit_index++) begin
      if ((bit_index + left >= int'(COEF_W) - 1) && (data[bit_index] != data[XF_W-1])) begin
        over = 1'b1;
      end
    end
    if (over) begin
      return data[XF_W-1] ? COEF_W'(1 <<< (COEF_W - 1)) : COEF_W'((1 <<< (COEF_W - 1)) - 1);
    end
    return COEF_W'(data) <<< left;
  endfunction

  // CAPTURE JOBS OF THE SWEEP
  // Stream 0 feeds the constraint IFFT path and stream 1 the constraint FFT path. The jobs are
  // taken at the sweep's first slot and move to the tap stage with its first word, because at
  // 5G the previous sweep is still tapping for four cycles.
  localparam int unsigned CapStreams = 2;

  typedef struct packed {
    logic             valid;
    logic [LaneW-1:0] lane;
    xf_tag_t          tag;
  } cap_job_t;

  cap_job_t [CapStreams-1:0] cap_pend_q;
  cap_job_t [CapStreams-1:0] cap_job_q;
  cap_job_t [CapStreams-1:0] cap_job;
  cap_job_t [CapStreams-1:0] job_now;
  logic     [     LaneW-1:0] last_lane;
  logic     [       LaneW:0] next_lane_q;
  logic     [       LaneW:0] after_next;
  logic     [       LaneW:0] after_next_q;

  assign job_now[0] = '{
          valid: snap_job_i.capture,
          lane: lane_of(snap_job_i.pair, snap_job_i.part),
          tag: '{
              kind: XF_CAP_IFFT,
              pair: snap_job_i.pair,
              part: snap_job_i.part,
              epoch: snap_job_i.epoch
          }
      };
  assign job_now[1] = '{
          valid: snap_job_i.capture && snap_job_i.capture_fft,
          lane: lane_of(snap_job_i.pair_fft, snap_job_i.part_fft),
          tag: '{
              kind: XF_CAP_IFFT,
              pair: snap_job_i.pair_fft,
              part: snap_job_i.part_fft,
              epoch: snap_job_i.epoch
          }
      };

  // The two lanes that follow this sweep's jobs are found in two registered steps. The job
  // holds for the whole block, so both are settled long before the next sweep starts.
  assign last_lane = job_now[1].valid ? job_now[1].lane : job_now[0].lane;

  // With one active lane the search finds that lane again, and both units measure it.
  assign after_next = lane_first_from(
      active_i,
      (next_lane_q[LaneW-1:0] == LaneW'(NUM_LANES - 1)) ? '0 : next_lane_q[LaneW-1:0] + 1'b1
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_lane_q  <= '0;
      after_next_q <= '0;
    end else begin
      next_lane_q <= job_now[0].valid ? lane_first_from(
          active_i, (last_lane == LaneW'(NUM_LANES - 1)) ? '0 : last_lane + 1'b1
      ) : lane_first_from(
          active_i, '0
      );
      after_next_q <= after_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_pend_q <= '0;
      cap_job_q  <= '0;
    end else begin
      if (sweep_first_i) begin
        for (int stream = 0; stream < CapStreams; stream++) begin
          cap_pend_q[stream]       <= job_now[stream];
          cap_pend_q[stream].valid <= job_now[stream].valid && !restart_i;
        end
      end
      if (tap_valid_i && tap_first_i) begin
        cap_job_q <= cap_pend_q;
      end
    end
  end

  assign cap_job = (tap_valid_i && tap_first_i) ? cap_pend_q : cap_job_q;

  // PEAKS OF THE NEXT LANES
  // Each sweep measures the peaks of the two lanes expected to be captured next, so the
  // capture can scale them to the stream word. The last slot is folded in combinationally,
  // because at 5G it arrives in the cycle before the next sweep's first capture word.
  logic       [CapStreams-1:0][ LaneW-1:0] meas_next_q;
  logic       [CapStreams-1:0][ LaneW-1:0] meas_lane_q;
  logic       [CapStreams-1:0][ SignW-1:0] meas_acc_q;
  logic       [CapStreams-1:0][ SignW-1:0] meas_bits;
  logic       [CapStreams-1:0]             meas_done_q;
  logic       [CapStreams-1:0][ LaneW-1:0] meas_done_lane_q;
  logic       [CapStreams-1:0][WidthW-1:0] meas_done_width_q;
  logic       [CapStreams-1:0][ LaneW-1:0] meas_lane;
  coef_cplx_t [CapStreams-1:0]             meas_coef;

  always_comb begin
    for (int unit = 0; unit < CapStreams; unit++) begin
      meas_lane[unit] = tap_first_i ? meas_next_q[unit] : meas_lane_q[unit];
      meas_coef[unit] = lane_coef(coef_rd_i, meas_lane[unit]);
      meas_bits[unit] = sign_changes(meas_coef[unit]) | (tap_first_i ? '0 : meas_acc_q[unit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_next_q       <= '0;
      meas_lane_q       <= '0;
      meas_acc_q        <= '0;
      meas_done_q       <= '0;
      meas_done_lane_q  <= '0;
      meas_done_width_q <= '0;
    end else begin
      if (restart_i) begin
        meas_done_q <= '0;
      end
      if (sweep_first_i && next_lane_q[LaneW]) begin
        meas_next_q[0] <= next_lane_q[LaneW-1:0];
      end
      if (sweep_first_i && after_next_q[LaneW]) begin
        meas_next_q[1] <= after_next_q[LaneW-1:0];
      end
      if (tap_valid_i) begin
        for (int unit = 0; unit < CapStreams; unit++) begin
          meas_lane_q[unit] <= meas_lane[unit];
          meas_acc_q[unit]  <= meas_bits[unit];
          if (tap_last_i) begin
            meas_done_q[unit]       <= !restart_i;
            meas_done_lane_q[unit]  <= meas_lane[unit];
            meas_done_width_q[unit] <= width_of(meas_bits[unit]);
          end
        end
      end
    end
  end

  // CAPTURE STREAMS
  // Without a measurement of the lane the widest scaling is taken, which cannot saturate.
  // Stream 1 leaves 7 cycles after stream 0. The odd offset puts the points of the two inverse
  // transforms into alternate cycles at the store, and 7 cycles give the store time to write the
  // first record before the second is complete.
  localparam int unsigned CapFftDelay = 7;

  logic       [ CapStreams-1:0][WidthW-1:0] cap_width;
  logic       [ CapStreams-1:0][WidthW-1:0] cap_width_q;
  coef_cplx_t [ CapStreams-1:0]             cap_coef;
  xf_stream_t [ CapStreams-1:0]             cap_q;
  xf_stream_t [CapFftDelay-1:0]             cap_fft_q;

  always_comb begin
    for (int stream = 0; stream < CapStreams; stream++) begin
      cap_width[stream] = tap_first_i ? WidthW'(COEF_W) : cap_width_q[stream];
      for (int unit = CapStreams - 1; unit >= 0; unit--) begin
        if (tap_first_i && meas_done_q[unit] && (meas_done_lane_q[unit] == cap_job[stream].lane))
        begin
          cap_width[stream] = meas_done_width_q[unit];
        end
      end
    end
  end

  // Stream 0 and the constraint launch both feed the constraint IFFT path and never share a
  // sweep, because a capture job holds the launch off. One lane select therefore serves both.
  logic [LaneW-1:0] tap_lane;

  assign tap_lane = cap_job[0].valid ? cap_job[0].lane : launch_lane_i;
  assign cap_coef[0] = lane_coef(coef_rd_i, tap_lane);
  assign cap_coef[1] = lane_coef(coef_rd_i, cap_job[1].lane);
  assign tap_coef_o = cap_coef[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_width_q <= {CapStreams{WidthW'(COEF_W)}};
      cap_q       <= '0;
      cap_fft_q   <= '0;
    end else begin
      for (int stream = 0; stream < CapStreams; stream++) begin
        if (tap_valid_i && tap_first_i) begin
          cap_width_q[stream] <= cap_width[stream];
        end
        cap_q[stream].valid <= cap_job[stream].valid && tap_valid_i;
        cap_q[stream].first <= cap_job[stream].valid && tap_valid_i && tap_first_i;
        cap_q[stream].last  <= cap_job[stream].valid && tap_valid_i && tap_last_i;
        cap_q[stream].idx   <= tap_slot_i;
        cap_q[stream].exp   <= XF_EXP_W'(int'(cap_width[stream]) + CapExpBase);
        cap_q[stream].tag   <= cap_job[stream].tag;
        if (cap_job[stream].valid && tap_valid_i) begin
          cap_q[stream].data.re <= cap_scale(cap_coef[stream].re, cap_width[stream]);
          cap_q[stream].data.im <= cap_scale(cap_coef[stream].im, cap_width[stream]);
        end else begin
          cap_q[stream].data <= '0;
        end
      end
      cap_fft_q[0] <= cap_q[1];
      for (int stage = 1; stage < CapFftDelay; stage++) begin
        cap_fft_q[stage] <= cap_fft_q[stage-1];
      end
    end
  end

  assign cap_o     = cap_q[0];
  assign cap_fft_o = cap_fft_q[CapFftDelay-1];

  // RESTORE JOBS
  // The two newest restore jobs are kept, because a block's spectra arrive while the next
  // block's job is already running.
  typedef struct packed {
    logic                   valid;
    logic [TAG_EPOCH_W-1:0] epoch;
  } res_job_t;

  res_job_t [1:0] res_job_q;
  res_job_t       res_now;

  assign res_now = '{valid: snap_job_i.restore, epoch: snap_job_i.epoch};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_job_q <= '0;
    end else if (restart_i || abort_i) begin
      res_job_q <= '0;
    end else if (res_now.valid && (res_now != res_job_q[0])) begin
      res_job_q[1] <= res_job_q[0];
      res_job_q[0] <= res_now;
    end
  end

  // RESTORE STREAMS
  // A block's spectra must enter with the sweep's restore stage, slot for slot, and every
  // stream must name one of its own lanes (8g + stream) and the epoch of a job that was seen.
  // The streams of one block may name lanes of different groups.
  logic       [NUM_RES_STREAMS-1:0]             res_take;
  logic       [NUM_RES_STREAMS-1:0]             res_live_q;
  logic       [NUM_RES_STREAMS-1:0][GroupW-1:0] res_group_q;
  logic       [NUM_RES_STREAMS-1:0]             res_hit_q;
  coef_cplx_t [NUM_RES_STREAMS-1:0]             res_coef_q;
  logic       [NUM_RES_STREAMS-1:0][GroupW-1:0] stream_group;

  always_comb begin
    for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
      logic [LaneW-1:0] lane;
      lane = lane_of(res_i[stream].tag.pair, res_i[stream].tag.part);
      stream_group[stream] = GroupW'(lane >> StreamW);
      res_take[stream] = res_valid_i && res_first_i && res_i[stream].valid &&
          res_i[stream].first && (res_i[stream].tag.kind == XF_RES_FFT) &&
          (lane[StreamW-1:0] == StreamW'(stream)) && (lane < LaneW'(NUM_LANES)) && (
          (res_job_q[0].valid && res_job_q[0].epoch == res_i[stream].tag.epoch) ||
          (res_job_q[1].valid && res_job_q[1].epoch == res_i[stream].tag.epoch)) && !restart_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_live_q  <= '0;
      res_group_q <= '0;
      res_hit_q   <= '0;
    end else begin
      if (restart_i || abort_i) begin
        res_live_q <= '0;
      end else if (res_valid_i && res_first_i) begin
        res_live_q  <= res_take;
        res_group_q <= stream_group;
      end
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        logic live;
        live = (res_valid_i && res_first_i) ? res_take[stream] : res_live_q[stream];
        res_hit_q[stream] <= live && res_valid_i && res_i[stream].valid &&
            (res_i[stream].idx == res_slot_i) && !restart_i && !abort_i;
      end
    end
  end

  // The scaled words are read only with res_hit_q, which is set in the same cycle.
  always_ff @(posedge clk_i) begin
    for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
      res_coef_q[stream].re <= res_scale(res_i[stream].data.re, res_i[stream].exp);
      res_coef_q[stream].im <= res_scale(res_i[stream].data.im, res_i[stream].exp);
    end
  end

  always_comb begin
    restore_o = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (GroupW'(lane >> StreamW) == res_group_q[lane%NUM_RES_STREAMS]) begin
        restore_o[lane] = res_hit_q[lane%NUM_RES_STREAMS];
      end
    end
  end

  assign restore_coef_o = res_coef_q;

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(restore_in_step, |res_hit_q, tap_valid_i)
  `ABT_ASSERT_IMPLY(capture_known, cap_o.valid, !$isunknown(cap_o))
  `ABT_ASSERT_IMPLY(capture_fft_known, cap_fft_o.valid, !$isunknown(cap_fft_o))
  `ABT_ASSERT_IMPLY(capture_lanes_ascend, job_now[1].valid, job_now[1].lane > job_now[0].lane)
  `ABT_ASSERT_KNOWN(restore_known, restore_o)
  `ABT_COVER(capture_measured, cap_o.valid && cap_o.first && (cap_width_q[0] != WidthW'(COEF_W)))
  `ABT_COVER(capture_fft_measured,
             cap_fft_o.valid && cap_fft_o.first && (cap_width_q[1] != WidthW'(COEF_W)))
  `ABT_COVER(restore_merged, |res_hit_q)
  `ABT_COVER(restore_dropped,
             res_valid_i && res_first_i && res_i[0].valid && res_i[0].first && !res_take[0])
  for (genvar stream = 0; stream < NUM_RES_STREAMS; stream++) begin : g_res_assert
    `ABT_ASSERT_IMPLY(restore_slot_aligned,
                      res_live_q[stream] && res_i[stream].valid && res_valid_i,
                      res_i[stream].idx == res_slot_i)
    `ABT_ASSERT_IMPLY(restore_coef_known, res_hit_q[stream], !$isunknown(res_coef_q[stream]))
  end

endmodule

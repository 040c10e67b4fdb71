// Capture tap and restore merge of the coefficient sweep.
`include "abt_assert.svh"

module abt_update_snap
  import abt_pkg::*;
  import abt_canc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  snap_job_t                        snap_job_i,
    input  logic       [      NUM_LANES-1:0] active_i,
    input  logic                             restart_i,
    input  logic                             sweep_first_i,  // first TX slot of a sweep
    input  logic                             res_valid_i,    // sweep slot at the restore stage
    input  logic                             res_first_i,
    input  logic       [         SLOT_W-1:0] res_slot_i,
    input  logic                             tap_valid_i,    // sweep slot at the coefficient read
    input  logic                             tap_first_i,
    input  logic                             tap_last_i,
    input  logic       [         SLOT_W-1:0] tap_slot_i,
    input  coef_word_t                       coef_rd_i,
    input  xf_stream_t [NUM_RES_STREAMS-1:0] res_i,
    output xf_stream_t                       cap_o,
    output logic       [      NUM_LANES-1:0] restore_o,
    output coef_cplx_t [NUM_RES_STREAMS-1:0] restore_coef_o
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
    localparam int unsigned WideW = 2 * XF_W + 2;
    logic signed [WideW-1:0] wide;
    logic signed [   XF_W:0] narrow;
    int signed               shift;
    shift = XF_W + CON_EXP_BIAS - int'(COEF_FRAC) - int'(exponent);
    // Only a shift past the data LSB rounds. It rounds half up with an increment between two
    // shifts of the data word, which is shorter than a wide add of the half LSB.
    if (shift > int'(XF_W)) begin
      narrow = (((XF_W + 1)'(data) >>> (shift - int'(XF_W) - 1)) + (XF_W + 1)'(1)) >>> 1;
      wide   = WideW'(narrow);
    end else begin
      wide = (WideW'(data) <<< XF_W) >>> shift;
    end
    if (wide > WideW'((1 <<< (COEF_W - 1)) - 1)) begin
      return COEF_W'((1 <<< (COEF_W - 1)) - 1);
    end
    if (wide < -WideW'(1 <<< (COEF_W - 1))) begin
      return COEF_W'(1 <<< (COEF_W - 1));
    end
    return COEF_W'(wide);
  endfunction

  // CAPTURE JOB OF THE SWEEP
  // The job is taken at the sweep's first slot and moves to the tap stage with its first word,
  // because at 5G the previous sweep is still tapping for four cycles.
  typedef struct packed {
    logic             valid;
    logic [LaneW-1:0] lane;
    xf_tag_t          tag;
  } cap_job_t;

  cap_job_t             cap_pend_q;
  cap_job_t             cap_job_q;
  cap_job_t             cap_job;
  logic     [LaneW-1:0] job_lane;
  logic     [  LaneW:0] next_lane;

  assign job_lane = lane_of(snap_job_i.pair, snap_job_i.part);
  assign next_lane = snap_job_i.capture ? lane_first_from(
      active_i, (job_lane == LaneW'(NUM_LANES - 1)) ? '0 : job_lane + 1'b1
  ) : lane_first_from(
      active_i, '0
  );

  assign cap_job = (tap_valid_i && tap_first_i) ? cap_pend_q : cap_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_pend_q <= '0;
      cap_job_q  <= '0;
    end else begin
      if (sweep_first_i) begin
        cap_pend_q <= '{
            valid: snap_job_i.capture && !restart_i,
            lane: job_lane,
            tag: '{
                kind: XF_CAP_IFFT,
                pair: snap_job_i.pair,
                part: snap_job_i.part,
                epoch: snap_job_i.epoch
            }
        };
      end
      if (tap_valid_i && tap_first_i) begin
        cap_job_q <= cap_pend_q;
      end
    end
  end

  // PEAK OF THE NEXT LANE
  // Each sweep measures the peak of the lane expected to be captured in the next one, so the
  // capture can scale it to the stream word. The last slot is folded in combinationally,
  // because at 5G it arrives in the cycle before the next sweep's first capture word.
  logic       [ LaneW-1:0] meas_next_q;
  logic       [ LaneW-1:0] meas_lane_q;
  logic       [ SignW-1:0] meas_acc_q;
  logic       [ SignW-1:0] meas_bits;
  logic                    meas_done_q;
  logic       [ LaneW-1:0] meas_done_lane_q;
  logic       [WidthW-1:0] meas_done_width_q;
  logic       [ LaneW-1:0] meas_lane;

  coef_cplx_t              meas_coef;

  assign meas_lane = tap_first_i ? meas_next_q : meas_lane_q;
  assign meas_bits = sign_changes(meas_coef) | (tap_first_i ? '0 : meas_acc_q);

  assign meas_coef = lane_coef(coef_rd_i, meas_lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_next_q       <= '0;
      meas_lane_q       <= '0;
      meas_acc_q        <= '0;
      meas_done_q       <= 1'b0;
      meas_done_lane_q  <= '0;
      meas_done_width_q <= '0;
    end else begin
      if (restart_i) begin
        meas_done_q <= 1'b0;
      end
      if (sweep_first_i && next_lane[LaneW]) begin
        meas_next_q <= next_lane[LaneW-1:0];
      end
      if (tap_valid_i) begin
        meas_lane_q <= meas_lane;
        meas_acc_q  <= meas_bits;
        if (tap_last_i) begin
          meas_done_q       <= !restart_i;
          meas_done_lane_q  <= meas_lane;
          meas_done_width_q <= width_of(meas_bits);
        end
      end
    end
  end

  // CAPTURE STREAM
  // Without a measurement of the lane the widest scaling is taken, which cannot saturate.
  logic       [WidthW-1:0] cap_width;
  logic       [WidthW-1:0] cap_width_q;
  coef_cplx_t              cap_coef;

  assign cap_width = (tap_first_i && meas_done_q && (meas_done_lane_q == cap_job.lane)) ?
      meas_done_width_q : (tap_first_i ? WidthW'(COEF_W) : cap_width_q);

  assign cap_coef = lane_coef(coef_rd_i, cap_job.lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_width_q <= WidthW'(COEF_W);
      cap_o       <= '0;
    end else begin
      if (tap_valid_i && tap_first_i) begin
        cap_width_q <= cap_width;
      end
      cap_o.valid <= cap_job.valid && tap_valid_i;
      cap_o.first <= cap_job.valid && tap_valid_i && tap_first_i;
      cap_o.last  <= cap_job.valid && tap_valid_i && tap_last_i;
      cap_o.idx   <= tap_slot_i;
      cap_o.exp   <= XF_EXP_W'(int'(cap_width) + CapExpBase);
      cap_o.tag   <= cap_job.tag;
      if (cap_job.valid && tap_valid_i) begin
        cap_o.data.re <= cap_scale(cap_coef.re, cap_width);
        cap_o.data.im <= cap_scale(cap_coef.im, cap_width);
      end else begin
        cap_o.data <= '0;
      end
    end
  end

  // RESTORE JOBS
  // The two newest restore jobs are kept, because a group's spectra arrive while the next
  // group's job is already running.
  typedef struct packed {
    logic                   valid;
    logic [GroupW-1:0]      group;
    logic [TAG_EPOCH_W-1:0] epoch;
  } res_job_t;

  res_job_t [1:0] res_job_q;
  res_job_t       job_now;

  assign job_now = '{
          valid: snap_job_i.restore,
          group: GroupW'(job_lane >> StreamW),
          epoch: snap_job_i.epoch
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_job_q <= '0;
    end else if (restart_i) begin
      res_job_q <= '0;
    end else if (job_now.valid && (job_now != res_job_q[0])) begin
      res_job_q[1] <= res_job_q[0];
      res_job_q[0] <= job_now;
    end
  end

  // RESTORE STREAMS
  // A group's spectra must enter with the sweep's restore stage, slot for slot, and every
  // stream must name its own lane of a group whose job was seen.
  logic       [NUM_RES_STREAMS-1:0]             res_take;
  logic       [NUM_RES_STREAMS-1:0]             res_live_q;
  logic       [         GroupW-1:0]             res_group_q;
  logic       [         GroupW-1:0]             res_group;
  logic       [NUM_RES_STREAMS-1:0]             res_hit_q;
  coef_cplx_t [NUM_RES_STREAMS-1:0]             res_coef_q;
  logic       [NUM_RES_STREAMS-1:0][GroupW-1:0] stream_group;

  always_comb begin
    res_group = res_group_q;
    for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
      logic [LaneW-1:0] lane;
      lane = lane_of(res_i[stream].tag.pair, res_i[stream].tag.part);
      stream_group[stream] = GroupW'(lane >> StreamW);
      res_take[stream] = res_valid_i && res_first_i && res_i[stream].valid &&
          res_i[stream].first && (res_i[stream].tag.kind == XF_RES_FFT) &&
          (lane[StreamW-1:0] == StreamW'(stream)) && (lane < LaneW'(NUM_LANES)) && (
          (res_job_q[0].valid && res_job_q[0].group == stream_group[stream] &&
           res_job_q[0].epoch == res_i[stream].tag.epoch) ||
          (res_job_q[1].valid && res_job_q[1].group == stream_group[stream] &&
           res_job_q[1].epoch == res_i[stream].tag.epoch)) && !restart_i;
    end
    if (res_valid_i && res_first_i) begin
      res_group = stream_group[0];
      for (int stream = NUM_RES_STREAMS - 1; stream >= 0; stream--) begin
        if (res_take[stream]) begin
          res_group = stream_group[stream];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_live_q  <= '0;
      res_group_q <= '0;
      res_hit_q   <= '0;
      res_coef_q  <= '0;
    end else begin
      if (restart_i) begin
        res_live_q <= '0;
      end else if (res_valid_i && res_first_i) begin
        res_live_q  <= res_take;
        res_group_q <= res_group;
      end
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        logic live;
        live = (res_valid_i && res_first_i) ? res_take[stream] : res_live_q[stream];
        res_hit_q[stream] <= live && res_valid_i && res_i[stream].valid &&
            (res_i[stream].idx == res_slot_i) && !restart_i;
        res_coef_q[stream].re <= res_scale(res_i[stream].data.re, res_i[stream].exp);
        res_coef_q[stream].im <= res_scale(res_i[stream].data.im, res_i[stream].exp);
      end
    end
  end

  always_comb begin
    restore_o = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (GroupW'(lane >> StreamW) == res_group_q) begin
        restore_o[lane] = res_hit_q[lane%NUM_RES_STREAMS];
      end
    end
  end

  assign restore_coef_o = res_coef_q;

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(restore_in_step, |res_hit_q, tap_valid_i)
  `ABT_ASSERT_IMPLY(capture_known, cap_o.valid, !$isunknown(cap_o))
  `ABT_ASSERT_KNOWN(restore_known, restore_o)
  `ABT_COVER(capture_measured, cap_o.valid && cap_o.first && (cap_width_q != WidthW'(COEF_W)))
  `ABT_COVER(restore_merged, |res_hit_q)
  `ABT_COVER(restore_dropped,
             res_valid_i && res_first_i && res_i[0].valid && res_i[0].first && !res_take[0])
  for (genvar stream = 0; stream < NUM_RES_STREAMS; stream++) begin : g_res_assert
    `ABT_ASSERT_IMPLY(restore_slot_aligned,
                      res_live_q[stream] && res_i[stream].valid && res_valid_i,
                      res_i[stream].idx == res_slot_i)
    `ABT_ASSERT_IMPLY(restore_coef_known, res_hit_q[stream], !$isunknown(res_coef_q[stream]))
    `ABT_ASSERT_IMPLY(restore_one_group, res_take[stream], stream_group[stream] == res_group)
  end

endmodule

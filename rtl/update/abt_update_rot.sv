// FFE phase quadrants of the slicer error, from FFE tap transforms in borrowed constraint slots.
`include "abt_assert.svh"

module abt_update_rot
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
  import abt_rxeq_pkg::FFE_MAIN;
#(
    parameter int unsigned LAUNCH_CYCLE = 5  // sweep cycle in which a constraint launch leaves
) (
    input logic clk_i,
    input logic rst_ni,
    input ctl_t ctl_i,
    input logic sweep_first_i,
    input logic [TAG_EPOCH_W-1:0] sweep_epoch_i,
    input logic restart_i,  // with sweep_first_i
    input logic capture_i,  // with sweep_first_i
    input ffe_taps_t ffe_taps_i,
    output logic borrow_o,  // with sweep_first_i
    output xf_stream_t ffe_o,
    input xf_stream_t con_i,
    output logic [NUM_PAIRS-1:0][NUM_SLOTS:0][1:0] quad_o,
    output logic [NUM_PAIRS-1:0] quad_valid_o
);

  // SCHEDULE
  // A borrowed sweep launches no constraint, so the constraint FFT path has a free frame
  // CON_FFT_START cycles after that launch would have left. 128 cycles is two sweeps at 5G and
  // one at 2.5G, so the job leaves in the sweep two (5G) or one (2.5G) after the borrowed one.
  localparam int unsigned PeriodW = 4;  // periodic refresh every 2^PeriodW sweeps
  localparam int unsigned JobSlots = 8;  // job records, indexed by sweep epoch
  localparam int unsigned JobW = $clog2(JobSlots);
  localparam int unsigned EmitCycle = LAUNCH_CYCLE + CON_FFT_START - 2 * BLOCK_LEN;  // first point
  localparam int unsigned CycleW = 8;
  localparam int unsigned TopBin = NUM_SLOTS;
  localparam int signed TapOffset = int'(FFE_MAIN) - int'(FFT_POINTS / 2);

  `ABT_STATIC_ASSERT(EmitCycle >= 2 && EmitCycle < BLOCK_LEN, "FFE job outside its sweep",
                     g_emit_failed)
  `ABT_STATIC_ASSERT(PeriodW <= TAG_EPOCH_W && JobW <= TAG_EPOCH_W, "epoch too short",
                     g_epoch_failed)
  `ABT_STATIC_ASSERT(FFE_MAIN < FFT_POINTS / 2 && FFE_TAPS - FFE_MAIN <= FFT_POINTS / 2,
                     "FFE taps do not fit the transform window", g_window_failed)

  typedef struct packed {
    logic                   valid;
    logic [PAIR_W-1:0]      pair;
    logic [TAG_EPOCH_W-1:0] epoch;
  } job_t;

  logic                 refresh_state;
  logic                 periodic;
  logic [NUM_PAIRS-1:0] pending_q;
  logic [   PAIR_W-1:0] next_pair_q;
  logic [   PAIR_W-1:0] pick_pair;
  logic                 restart_any;

  assign restart_any = ctl_i.pipe_restart || (ctl_i.state == ST_RESTORE);
  assign refresh_state = ctl_i.state inside {ST_EQ, ST_EXCHANGE, ST_DATA};
  assign periodic = sweep_epoch_i[PeriodW-1:0] == '0;

  // A pending pair goes first, lowest first, otherwise the round robin.
  always_comb begin
    pick_pair = next_pair_q;
    for (int pair = NUM_PAIRS - 1; pair >= 0; pair--) begin
      if (pending_q[pair]) begin
        pick_pair = PAIR_W'(pair);
      end
    end
  end

  // Refreshes run only where the FFE is trained and the cancellers wait or track, so training
  // keeps every constraint slot. The restore loads the FFE taps, so its pairs wait for DATA.
  // A capture sweep is never borrowed, because the capture needs the constraint FFT path free
  // of forward jobs from the sweep after its first one.
  assign borrow_o = sweep_first_i && !restart_i && !restart_any && refresh_state &&
      !capture_i && ((|pending_q) || periodic);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '1;
      next_pair_q <= '0;
    end else if (restart_any) begin
      pending_q <= '1;
    end else if (borrow_o) begin
      pending_q[pick_pair] <= 1'b0;
      next_pair_q          <= pick_pair + 1'b1;
    end
  end

  // JOB RECORDS
  job_t [   JobSlots-1:0] job_q;
  logic                   rate_2g5_q;
  logic [     CycleW-1:0] sweep_cycle_q;
  logic [TAG_EPOCH_W-1:0] sweep_epoch_q;
  logic [TAG_EPOCH_W-1:0] emit_epoch;
  job_t                   emit_job;
  logic                   emit_start;
  logic                   accept;
  job_t                   expected;

  assign emit_epoch = sweep_epoch_q - TAG_EPOCH_W'(rate_2g5_q ? 1 : 2);
  assign emit_job = job_q[emit_epoch[JobW-1:0]];
  assign emit_start = (sweep_cycle_q == CycleW'(EmitCycle - 2)) && emit_job.valid &&
      (emit_job.epoch == emit_epoch) && !restart_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cycle_q <= '1;
      sweep_epoch_q <= '0;
      rate_2g5_q    <= 1'b0;
    end else if (sweep_first_i) begin
      sweep_cycle_q <= CycleW'(1);
      sweep_epoch_q <= sweep_epoch_i;
      rate_2g5_q    <= ctl_i.rate == RATE_2G5;
    end else if (sweep_cycle_q != '1) begin
      sweep_cycle_q <= sweep_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (restart_any) begin
      job_q <= '0;
    end else begin
      if (borrow_o) begin
        job_q[sweep_epoch_i[JobW-1:0]] <= '{valid: 1'b1, pair: pick_pair, epoch: sweep_epoch_i};
      end
      if (accept) begin
        job_q[con_i.tag.epoch[JobW-1:0]].valid <= 1'b0;
      end
    end
  end

  // TAP STREAM
  // Tap i sits at sample i - FFE_MAIN + 64, so the main cursor lands on sample 64. Every tap
  // then lies inside the window without wrapping, and the transform of the shifted taps is
  // (-1)^k times the response about the main cursor.
  logic              streaming_q;
  logic [SLOT_W-1:0] point_q;
  job_t              stream_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q  <= 1'b0;
      point_q      <= '0;
      stream_job_q <= '0;
    end else if (restart_any) begin
      streaming_q <= 1'b0;
    end else if (emit_start) begin
      streaming_q  <= 1'b1;
      point_q      <= '0;
      stream_job_q <= emit_job;
    end else if (streaming_q) begin
      point_q <= point_q + 1'b1;
      if (point_q == SLOT_W'(NUM_SLOTS - 1)) begin
        streaming_q <= 1'b0;
      end
    end
  end

  function automatic logic signed [XF_W-1:0] tap_at(logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps,
                                                    int unsigned sample);
    int signed tap;
    tap = int'(sample) + TapOffset;
    if (tap < 0 || tap >= int'(FFE_TAPS)) begin
      return '0;
    end
    return XF_W'($signed(taps[tap]));
  endfunction

  logic     [FFE_TAPS-1:0][FFE_COEF_W-1:0] stream_taps;
  xf_cplx_t                                point_data;

  assign stream_taps = ffe_taps_i[stream_job_q.pair];

  always_comb begin
    point_data = '0;
    for (int point = 0; point < NUM_SLOTS; point++) begin
      if (point_q == SLOT_W'(point)) begin
        point_data.re = tap_at(stream_taps, 2 * point);
        point_data.im = tap_at(stream_taps, 2 * point + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_o <= '0;
    end else begin
      ffe_o.valid <= streaming_q && !restart_any;
      ffe_o.first <= streaming_q && (point_q == '0);
      ffe_o.last <= streaming_q && (point_q == SLOT_W'(NUM_SLOTS - 1));
      ffe_o.idx <= point_q;
      ffe_o.data <= streaming_q ? point_data : '0;
      ffe_o.exp <= XF_EXP_W'(-int'(FFE_COEF_FRAC));
      ffe_o.tag <= '{
          kind: XF_FFE_FFT,
          pair: stream_job_q.pair,
          part: '0,
          epoch: stream_job_q.epoch
      };
    end
  end

  // RESULTS
  // A result is taken only if its tag names a job still on record.
  logic              writing_q;
  logic [PAIR_W-1:0] write_pair_q;

  assign expected = job_q[con_i.tag.epoch[JobW-1:0]];
  assign accept = con_i.valid && con_i.first && (con_i.tag.kind == XF_FFE_FFT) &&
      expected.valid && (expected.pair == con_i.tag.pair) && (expected.epoch == con_i.tag.epoch) &&
      !restart_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q    <= 1'b0;
      write_pair_q <= '0;
    end else if (restart_any || (con_i.valid && con_i.last)) begin
      writing_q <= 1'b0;
    end else if (accept) begin
      writing_q    <= 1'b1;
      write_pair_q <= con_i.tag.pair;
    end
  end

  // QUADRANTS
  // q = round(phase / 90 degrees) mod 4 from the signs of re + im and re - im. The shifted
  // window adds 180 degrees to every odd bin. Slot 0 carries the real bins 0 and 64.
  function automatic logic bin_odd(logic [SLOT_W-1:0] slot);
    return slot[0] ? PAIR_SECOND_BIN[slot[SLOT_W-1:1]][0] : PAIR_FIRST_BIN[slot[SLOT_W-1:1]][0];
  endfunction

  function automatic logic [1:0] quadrant(xf_cplx_t value, logic odd);
    logic signed [XF_W:0] sum;
    logic signed [XF_W:0] diff;
    logic [1:0] quad;
    sum  = (XF_W + 1)'(value.re) + (XF_W + 1)'(value.im);
    diff = (XF_W + 1)'(value.re) - (XF_W + 1)'(value.im);
    quad = {sum[XF_W], sum[XF_W] ^ diff[XF_W]};
    return quad + {odd, 1'b0};
  endfunction

  logic [NUM_PAIRS-1:0][NUM_SLOTS:0][1:0] quad_q;
  logic [NUM_PAIRS-1:0]                   quad_valid_q;
  logic                                   take;
  logic [   PAIR_W-1:0]                   take_pair;

  assign take = con_i.valid && (accept || writing_q);
  assign take_pair = accept ? con_i.tag.pair : write_pair_q;

  // The quadrants of a pair are read only once quad_valid_q has followed a complete result, so
  // they need no reset.
  always_ff @(posedge clk_i) begin
    if (take) begin
      if (con_i.idx == '0) begin
        quad_q[take_pair][0]      <= {con_i.data.re[XF_W-1], 1'b0};
        quad_q[take_pair][TopBin] <= {con_i.data.im[XF_W-1], 1'b0};
      end else begin
        quad_q[take_pair][con_i.idx] <= quadrant(con_i.data, bin_odd(con_i.idx));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q <= '0;
    end else if (restart_any) begin
      quad_valid_q <= '0;
    end else if (take && con_i.last) begin
      quad_valid_q[take_pair] <= 1'b1;
    end
  end

  assign quad_o = quad_q;
  assign quad_valid_o = quad_valid_q;

  logic unused;
  assign unused = ^{ctl_i, con_i.exp, stream_job_q.valid};

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(emit_after_stream, emit_start,
                    !streaming_q || (point_q == SLOT_W'(NUM_SLOTS - 1)))
  `ABT_ASSERT_IMPLY(result_not_overlapping, con_i.valid && con_i.first, !writing_q)
  `ABT_ASSERT_IMPLY(result_slot_order, take && !accept, con_i.idx != '0)
  `ABT_ASSERT_KNOWN(stream_known, ffe_o)
  `ABT_ASSERT_KNOWN(control_known, {borrow_o, pending_q, quad_valid_q, writing_q, streaming_q})
  `ABT_COVER(refresh_after_restart, accept && !quad_valid_q[con_i.tag.pair])

endmodule

// Capture job issue and the match of capture results to issued jobs.
`include "abt_assert.svh"

module abt_snap_jobs
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic block_last_i,
    input logic abort_i,
    input logic idle_i,
    input logic clear_i,
    input logic cancel_i,
    input rate_e rate_i,
    input logic [3:0] parts_i,
    input logic quiet_i,  // no forward job left on the constraint FFT path
    input logic cap_valid_i,
    input xf_tag_t cap_tag_i,
    output logic result_match_o,
    output logic [ID_W-1:0] result_lane_o,
    output logic jobs_left_o,
    output logic tail_done_o,  // tail blocks passed after the last job
    output snap_job_t job_o
);

  // Blocks after the last capture job before missing records end the capture.
  localparam int unsigned TailBlocks = 8;
  // Job blocks before the second capture stream joins, unless the capture starts quiet. The
  // constraint FFT path must first drain the last constraint launched before the boundary, 27
  // cycles ahead of the join at both rates.
  localparam int unsigned JoinBlocks5g = 5;
  localparam int unsigned JoinBlocks2g5 = 2;
  localparam int unsigned JoinW = 3;

  logic      [     PAIR_W-1:0] job_pair_q;
  logic      [     PART_W-1:0] job_part_q;
  logic                        jobs_left_q;
  logic      [            3:0] tail_q;
  logic      [      JoinW-1:0] join_q;
  logic      [      JoinW-1:0] join_blocks;
  logic                        job_issue;
  snap_job_t                   job_q;
  logic      [TAG_EPOCH_W-1:0] blocks_q;  // since the boundary, saturating
  logic      [       ID_W-1:0] issued_last_q;  // highest lane issued
  logic      [TAG_EPOCH_W-1:0] result_age;
  logic      [       ID_W-1:0] result_lane;
  logic                        result_match;

  // CAPTURE JOBS
  typedef struct packed {
    logic              last;  // no active lane follows
    logic [PAIR_W-1:0] pair;
    logic [PART_W-1:0] part;
  } job_lane_t;

  job_lane_t second_lane;
  job_lane_t third_lane;

  // Jobs go out in lane order over the active partitions. The first is set in the cycle after
  // capture_i and holds to the end of the boundary block, so the sweep that starts in that
  // block already captures. Each later job is set in the last cycle of a block and holds for
  // the whole next block. From the join on, a job names a second lane for the constraint FFT
  // path.
  function automatic job_lane_t lane_after(rate_e rate, logic [3:0] parts, logic [PAIR_W-1:0] pair,
                                           logic [PART_W-1:0] part);
    logic      [PART_W:0] next;
    job_lane_t            after;
    next       = part_next(rate, parts, part);
    after.part = next[PART_W-1:0];
    after.pair = next[PART_W] ? pair + 1'b1 : pair;
    after.last = next[PART_W] && (pair == PAIR_W'(NUM_PAIRS - 1));
    return after;
  endfunction

  assign join_blocks = (rate_i == RATE_5G) ? JoinW'(JoinBlocks5g) : JoinW'(JoinBlocks2g5);
  assign job_issue   = clear_i || block_last_i;
  assign second_lane = lane_after(rate_i, parts_i, job_pair_q, job_part_q);
  assign third_lane  = lane_after(rate_i, parts_i, second_lane.pair, second_lane.part);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q         <= '0;
      job_pair_q    <= '0;
      job_part_q    <= '0;
      jobs_left_q   <= 1'b0;
      tail_q        <= '0;
      join_q        <= '0;
      blocks_q      <= '0;
      issued_last_q <= '0;
    end else if (abort_i || idle_i) begin
      job_q         <= '0;
      job_pair_q    <= '0;
      job_part_q    <= '0;
      jobs_left_q   <= 1'b1;
      tail_q        <= '0;
      join_q        <= '0;
      blocks_q      <= '0;
      issued_last_q <= '0;
    end else if (job_issue) begin
      job_q <= '0;
      if (block_last_i && (blocks_q != '1)) begin
        blocks_q <= blocks_q + 1'b1;
      end
      if (jobs_left_q) begin
        job_q.capture <= 1'b1;
        job_q.pair    <= job_pair_q;
        job_q.part    <= job_part_q;
        job_q.epoch   <= TAG_EPOCH_W'(clear_i ? epoch_i : epoch_i + 1'b1);
        if (((join_q == join_blocks) || quiet_i) && !second_lane.last) begin
          job_q.capture_fft <= 1'b1;
          job_q.pair_fft    <= second_lane.pair;
          job_q.part_fft    <= second_lane.part;
          job_pair_q        <= third_lane.pair;
          job_part_q        <= third_lane.part;
          jobs_left_q       <= !third_lane.last;
          issued_last_q     <= lane_of(second_lane.pair, second_lane.part);
        end else begin
          job_pair_q    <= second_lane.pair;
          job_part_q    <= second_lane.part;
          jobs_left_q   <= !second_lane.last;
          issued_last_q <= lane_of(job_pair_q, job_part_q);
        end
        if (join_q != join_blocks) begin
          join_q <= join_q + 1'b1;
        end
      end else if (block_last_i && cancel_i && (tail_q != 4'(TailBlocks))) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // RESULT MATCH
  // A result is taken only for a job of this capture. Jobs go out in lane order, and each
  // carries the epoch of the block that holds it, so a result left over from an aborted
  // capture names a block before this boundary or a lane not issued yet.
  assign result_lane = lane_of(cap_tag_i.pair, cap_tag_i.part);
  assign result_age = TAG_EPOCH_W'(epoch_i) - cap_tag_i.epoch;
  assign result_match = cap_valid_i && (cap_tag_i.kind == XF_CAP_IFFT) &&
      (result_age <= blocks_q) && (result_lane <= issued_last_q);

  assign result_match_o = result_match;
  assign result_lane_o = result_lane;
  assign jobs_left_o = jobs_left_q;
  assign tail_done_o = tail_q == 4'(TailBlocks);
  assign job_o = job_q;

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(second_job_follows, job_q.capture_fft, job_q.capture)
  `ABT_ASSERT_KNOWN(jobs_known, {job_q.capture, job_q.capture_fft, jobs_left_q, tail_q})

endmodule

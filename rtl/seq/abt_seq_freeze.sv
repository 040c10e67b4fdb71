// Per-pair adaptation freeze on clipping or an MSE jump.
`include "abt_assert.svh"

module abt_seq_freeze
  import abt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic block_last_i,
    input logic enable_i,  // clipping counts
    input logic jump_enable_i,  // MSE jumps count
    input logic limit_enable_i,  // freeze limit counts
    input logic [NUM_PAIRS-1:0] clip_i,
    input logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_i,
    input logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt_i,
    input logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_block_i,
    input logic [MSE_W-1:0] eq_threshold_i,
    input logic [JUMP_RATIO_W-1:0] jump_ratio_i,
    input logic [MSE_W-1:0] jump_floor_i,
    input logic [7:0] hold_blocks_i,
    input rate_e rate_i,  // rate after this cycle
    input logic rate_change_i,  // block end into another rate
    input logic [15:0] freeze_limit_i,
    output logic [NUM_PAIRS-1:0] freeze_o,  // combinational, registered by the sequencer
    output logic limit_hit_o  // one cycle, first block past the limit
);

  // SHORTEST HOLD
  // A clipped sample reaches the DC trim 297 cycles after its clip flag at 5G and the AGC
  // update 3 cycles later (356 and 6 at 2.5G). A freeze lasts at least a cycle past hold - 1
  // block ends, so shorter holds are raised to these, which let neither loop take the sample.
  localparam logic [7:0] HoldMin5g = 8'd6;
  localparam logic [7:0] HoldMin2g5 = 8'd4;

  logic [7:0] hold_min;
  logic [7:0] hold_length;

  assign hold_min = (rate_i == RATE_5G) ? HoldMin5g : HoldMin2g5;
  assign hold_length = (hold_blocks_i < hold_min) ? hold_min : hold_blocks_i;

  localparam int unsigned ScaledW = MSE_W + JUMP_RATIO_W;
  localparam int unsigned LevelW = ScaledW - JUMP_RATIO_FRAC;

  logic [NUM_PAIRS-1:0]       trigger;
  logic [NUM_PAIRS-1:0]       freeze;
  logic [NUM_PAIRS-1:0][ 7:0] clip_hold_q;
  logic [NUM_PAIRS-1:0][ 7:0] jump_hold_q;
  logic [NUM_PAIRS-1:0][15:0] frozen_blocks_q;
  logic [NUM_PAIRS-1:0]       limit_seen_q;
  logic [NUM_PAIRS-1:0]       limit_hit;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    logic [LevelW-1:0] scaled;
    logic [LevelW-1:0] level;
    logic [LevelW-1:0] level_q;
    logic              above_level;
    logic              above_exit;
    logic              caught_up;
    logic              counts;
    logic              clip;
    logic              jump;
    logic              jumped;
    logic              jump_reload;
    logic              armed_q;

    // JUMP LEVEL
    // Registered, because the long-term MSE moves by at most one LSB a symbol.
    assign scaled = LevelW'((ScaledW'(mse_lt_i[pair]) * ScaledW'(jump_ratio_i)) >> JUMP_RATIO_FRAC);
    assign level = (scaled > LevelW'(jump_floor_i)) ? scaled : LevelW'(jump_floor_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_q <= '1;
      end else begin
        level_q <= level;
      end
    end

    // JUMP CHECK
    assign above_level = LevelW'(mse_block_i[pair]) > level_q;
    assign above_exit = mse_i[pair] >= eq_threshold_i;
    assign caught_up = mse_lt_i[pair] >= mse_i[pair];
    assign counts = armed_q || (mse_block_i[pair] >= eq_threshold_i);
    assign clip = enable_i && clip_i[pair];
    assign jump = jump_enable_i && above_level && counts;
    assign jumped = jump_enable_i && (jump_hold_q[pair] != '0);

    // A jumped pair thaws only after a whole hold under the EQ exit level, so a pair whose
    // MSE hovers around that level stays frozen and reaches the freeze limit.
    assign jump_reload = jump || (jumped && above_exit);

    // The block MSEs of a pair that has settled at a new level scatter on both sides of a
    // level taken from its held long-term MSE. The pair is therefore armed again only after
    // its thaw, once its long-term MSE has caught up with its short-term MSE.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q <= 1'b1;
      end else if (!jump_enable_i) begin
        armed_q <= 1'b1;
      end else if (jump) begin
        armed_q <= 1'b0;
      end else if (!jumped && caught_up) begin
        armed_q <= 1'b1;
      end
    end

    // HOLD TIMERS
    // Apart, so that the end of DATA clears a jump hold and leaves a clip hold running.
    // A running clip hold starts again with the new rate's length at a rate change. The
    // canceller sum replays the blocks from before the change at the new rate, and a 2.5G hold
    // counted on in 5G blocks ended before such a clipped sample reached the AGC.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clip_hold_q[pair] <= '0;
      end else if (clip || (rate_change_i && (clip_hold_q[pair] != '0))) begin
        clip_hold_q[pair] <= hold_length;
      end else if (block_last_i && (clip_hold_q[pair] != '0)) begin
        clip_hold_q[pair] <= clip_hold_q[pair] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jump_hold_q[pair] <= '0;
      end else if (!jump_enable_i) begin
        jump_hold_q[pair] <= '0;
      end else if (jump_reload) begin
        jump_hold_q[pair] <= hold_length;
      end else if (block_last_i && (jump_hold_q[pair] != '0)) begin
        jump_hold_q[pair] <= jump_hold_q[pair] - 1'b1;
      end
    end

    assign trigger[pair] = clip || jump;
    assign freeze[pair] = clip || (clip_hold_q[pair] != '0) || jump_reload || jumped;
    assign limit_hit[pair] = limit_enable_i && (freeze_limit_i != '0) && freeze[pair] &&
        !limit_seen_q[pair] && (frozen_blocks_q[pair] >= freeze_limit_i);

    // FREEZE LENGTH
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        frozen_blocks_q[pair] <= '0;
        limit_seen_q[pair]    <= 1'b0;
      end else if (!freeze[pair]) begin
        frozen_blocks_q[pair] <= '0;
        limit_seen_q[pair]    <= 1'b0;
      end else begin
        if (block_last_i && (frozen_blocks_q[pair] != '1)) begin
          frozen_blocks_q[pair] <= frozen_blocks_q[pair] + 1'b1;
        end
        if (limit_hit[pair]) begin
          limit_seen_q[pair] <= 1'b1;
        end
      end
    end

    `ABT_COVER(thaw_disarmed, jump_enable_i && !armed_q && !freeze[pair])
    `ABT_COVER(rearm_after_thaw, jump_enable_i && !armed_q && !jumped && caught_up && !jump)
  end

  assign freeze_o = freeze;
  assign limit_hit_o = |limit_hit;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(freeze_known, freeze)
  `ABT_ASSERT_IMPLY(hold_follows_trigger, trigger != '0, freeze != '0)
  `ABT_ASSERT_NEXT(limit_hit_once, limit_hit_o, !limit_hit_o)

endmodule

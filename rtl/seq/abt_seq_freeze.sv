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
    input logic [MSE_W-1:0] jump_margin_i,
    input logic [7:0] hold_blocks_i,
    input rate_e rate_i,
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

  logic [NUM_PAIRS-1:0]       trigger;
  logic [NUM_PAIRS-1:0]       freeze;
  logic [NUM_PAIRS-1:0][ 7:0] hold_q;
  logic [NUM_PAIRS-1:0][15:0] frozen_blocks_q;
  logic [NUM_PAIRS-1:0]       limit_seen_q;
  logic [NUM_PAIRS-1:0]       limit_hit;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    logic [MSE_W:0] jump_level;
    logic           jump;

    assign jump_level = {1'b0, mse_lt_i[pair]} + {1'b0, jump_margin_i};
    assign jump = jump_enable_i && ({1'b0, mse_i[pair]} > jump_level);
    assign trigger[pair] = (enable_i && clip_i[pair]) || jump;
    assign freeze[pair] = trigger[pair] || (hold_q[pair] != '0);
    assign limit_hit[pair] = limit_enable_i && (freeze_limit_i != '0) && freeze[pair] &&
        !limit_seen_q[pair] && (frozen_blocks_q[pair] >= freeze_limit_i);

    // HOLD TIMER
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[pair] <= '0;
      end else if (trigger[pair]) begin
        hold_q[pair] <= hold_length;
      end else if (block_last_i && (hold_q[pair] != '0)) begin
        hold_q[pair] <= hold_q[pair] - 1'b1;
      end
    end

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
  end

  assign freeze_o = freeze;
  assign limit_hit_o = |limit_hit;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(freeze_known, freeze)
  `ABT_ASSERT_IMPLY(hold_follows_trigger, trigger != '0, freeze != '0)
  `ABT_ASSERT_NEXT(limit_hit_once, limit_hit_o, !limit_hit_o)

endmodule

// Block time base shared by every unit of the block pipeline.
`include "abt_assert.svh"

module abt_seq_timebase
  import abt_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      rate_load_i,   // take rate_i at the next block boundary
    input  rate_e     rate_i,
    output logic      block_last_o,  // last cycle of the running block
    output timebase_t timebase_o
);

  localparam logic [CYCLE_W-1:0] LastCycle5G = CYCLE_W'(BLOCK_LEN - 1);
  localparam logic [CYCLE_W-1:0] LastCycle2G5 = CYCLE_W'(2 * BLOCK_LEN - 1);

  timebase_t timebase_q;
  timebase_t timebase_d;
  logic      block_last;

  assign block_last = timebase_q.cycle == ((timebase_q.rate == RATE_5G) ? LastCycle5G : LastCycle2G5);

  // NEXT CYCLE
  always_comb begin
    timebase_d = timebase_q;

    if (block_last) begin
      timebase_d.cycle = '0;
      timebase_d.epoch = timebase_q.epoch + 1'b1;
      if (rate_load_i) begin
        timebase_d.rate = rate_i;
      end
    end else begin
      timebase_d.cycle = timebase_q.cycle + 1'b1;
    end

    timebase_d.blk_start = timebase_d.cycle == '0;
    timebase_d.sym_en = (timebase_d.rate == RATE_5G) || !timebase_d.cycle[0];
  end

  // Reset parks the count on the last cycle of a block with the symbol enable low, so no
  // strobe leaves the block during reset and block 0 starts in the first cycle after it.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timebase_q.sym_en    <= 1'b0;
      timebase_q.blk_start <= 1'b0;
      timebase_q.cycle     <= LastCycle5G;
      timebase_q.epoch     <= '1;
      timebase_q.rate      <= RATE_5G;
      running_q            <= 1'b0;
    end else begin
      timebase_q <= timebase_d;
      running_q  <= 1'b1;
    end
  end

  assign block_last_o = block_last;
  assign timebase_o   = timebase_q;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(timebase_known, timebase_q)
  `ABT_ASSERT(start_at_cycle_zero, timebase_q.blk_start == (timebase_q.cycle == '0))
  `ABT_ASSERT_IMPLY(symbol_every_cycle_5g, running_q && (timebase_q.rate == RATE_5G),
                    timebase_q.sym_en)
  `ABT_ASSERT_IMPLY(symbol_even_cycles_2g5, running_q && (timebase_q.rate == RATE_2G5),
                    timebase_q.sym_en == !timebase_q.cycle[0])
  `ABT_ASSERT_IMPLY(cycle_in_block, timebase_q.rate == RATE_5G, timebase_q.cycle <= LastCycle5G)
  // The look-back checks skip the first edge after a reset, because a reset pulse
  // shorter than a cycle falls between two edges and disable iff never sees it.
  `ABT_ASSERT(rate_changes_at_start, !running_q || $stable(timebase_q.rate) || timebase_q.blk_start)
  `ABT_ASSERT(epoch_steps_at_start, !running_q || $stable(timebase_q.epoch) || timebase_q.blk_start)

endmodule

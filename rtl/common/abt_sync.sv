// Multi-flop synchronizer for signals entering the clk_i domain.
`include "abt_assert.svh"

module abt_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Every bit is synchronized on its own, so a multi-bit d_i must be Gray coded or held
  // stable by a handshake while it is sampled.
  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_q[i] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int i = 1; i < STAGES; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[STAGES-1];

  // ASSERTIONS
  `ABT_STATIC_ASSERT(STAGES >= 2, "abt_sync needs at least two stages")

endmodule

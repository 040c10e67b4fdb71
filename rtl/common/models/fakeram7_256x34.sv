// Simulation model of the ASAP7 fakeram7_256x34 single-port macro with its pin names.
`include "abt_assert.svh"

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] mem[256];

  // A write drives the output unknown, so nothing may rely on it.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(enable_known, ce_in, clk, 1'b1)
  `ABT_ASSERT_IMPLY(controls_known, ce_in, !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule

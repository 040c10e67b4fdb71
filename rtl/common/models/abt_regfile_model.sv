// Behavioural model of an ASAP7 1R1W register-file macro, for simulation only.
`include "abt_assert.svh"

module abt_regfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 64,
    localparam int unsigned AddrWidth = $clog2(WORDS)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     BITS-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     BITS-1:0] wdata_in,
    input  logic [     BITS-1:0] wmask_in
);

  // The read samples the array before the write of the same edge lands, so a read of the
  // word being written returns the old data when both clocks are the same.
  logic [BITS-1:0] mem           [WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
  // The check reads only the previous edge's inputs, so it holds from a random start state.
  logic [BITS-1:0] addressed_word;

  assign addressed_word = mem[raddr_in];

  `ABT_ASSERT_NEXT(read_during_write_old, ren_in && wen_in && (raddr_in == waddr_in),
                   rdata_out == $past(addressed_word), rclk, 1'b1)
  `ABT_ASSERT_KNOWN(read_enable_known, ren_in, rclk, 1'b1)
  `ABT_ASSERT_KNOWN(write_enable_known, wen_in, wclk, 1'b1)
  `ABT_ASSERT_IMPLY(read_address_known, ren_in, !$isunknown(raddr_in), rclk, 1'b1)
  `ABT_ASSERT_IMPLY(write_address_known, wen_in, !$isunknown(waddr_in), wclk, 1'b1)

endmodule

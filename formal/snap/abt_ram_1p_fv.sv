// Stand-in for the one-port RAM wrapper in proofs, with free contents.
module abt_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 34,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

`ifdef SNAP_FV_FREE_RAM

  // Every read returns any value, which is enough for properties of control.
  (* anyseq *)logic [WIDTH-1:0] any_data;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= any_data;
    end
  end

  assign rdata_o = rdata_q;

`else

  // The array starts with any contents and keeps them across a reset.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule

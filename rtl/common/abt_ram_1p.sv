// Single-port RAM held in flops or ASAP7 fakeram7_256x34 macros.
`include "abt_assert.svh"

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

  // rdata_o is valid in the cycle after a read (en_i high, we_i low) and holds its value
  // until the next read or reset. A write leaves it undefined in the macro configuration.
  // A reset leaves the array as it was.

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  if (UseFlops) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // TILE GEOMETRY
    localparam int unsigned TileWidth = 34;
    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileAddrWidth = 8;
    localparam int unsigned Tiles = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned Banks = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + BankWidth;
    localparam int unsigned PaddedWidth = Tiles * TileWidth;
    localparam int unsigned BankSlots = 2 ** BankWidth;

    logic [FullAddrWidth-1:0] addr_full;
    logic [    BankWidth-1:0] bank_select;
    logic [    BankWidth-1:0] rd_bank_q;
    logic [  PaddedWidth-1:0] wdata_padded;
    logic [  PaddedWidth-1:0] bank_data    [BankSlots];
    logic [  PaddedWidth-1:0] rdata_padded;

    assign addr_full = FullAddrWidth'(addr_i);
    assign bank_select = addr_full[FullAddrWidth-1-:BankWidth];
    assign wdata_padded = PaddedWidth'(wdata_i);

    // BANK SELECT
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q <= '0;
      end else if (en_i && !we_i) begin
        rd_bank_q <= bank_select;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_en;

      assign bank_en = en_i && (bank_select == BankWidth'(bank));

      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_en),
            .we_in  (we_i),
            .addr_in(addr_full[TileAddrWidth-1:0]),
            .wd_in  (wdata_padded[tile*TileWidth+:TileWidth]),
            .rd_out (bank_data[bank][tile*TileWidth+:TileWidth])
        );
      end
    end

    // READ MUX
    for (genvar bank = Banks; bank < BankSlots; bank++) begin : g_no_bank
      assign bank_data[bank] = '0;
    end

    assign rdata_padded = bank_data[rd_bank_q];
    assign rdata_o = rdata_padded[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedWidth-1:WIDTH];
    end

  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(enable_known, en_i)
  `ABT_ASSERT_IMPLY(controls_known, en_i, !$isunknown({we_i, addr_i}))
  `ABT_ASSERT_IMPLY(addr_in_range, en_i, 32'(addr_i) < DEPTH)

endmodule

// Two-port RAM with one read and one write port, held in flops or ASAP7 register-file macros.
`include "abt_assert.svh"

module abt_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit GATED = 1'b0,  // flop array: one clock gate per word instead of write enables
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    WIDTH-1:0] wr_data_i
);

  // A read of the address written in the same cycle returns the old word. rd_data_o holds
  // its value until the next read or reset. Both hold for the flop array and for the macro
  // models. A reset leaves the array as it was.

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  if (UseFlops) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    if (GATED) begin : g_gated

      // WORD CLOCKS
      // ASAP7 has no flop with an enable, so a write enable costs a multiplexer on every
      // bit. A gated word clock costs one cell per word.
      for (genvar word = 0; word < DEPTH; word++) begin : g_word
        logic             clk_word;
        logic [WIDTH-1:0] word_q;

        abt_clk_gate u_gate (
            .clk_i    (clk_i),
            .en_i     (wr_en_i && (wr_addr_i == AddrWidth'(word))),
            .test_en_i(1'b0),
            .clk_o    (clk_word)
        );

        always_ff @(posedge clk_word) begin
          word_q <= wr_data_i;
        end

        assign mem_q[word] = word_q;
      end

    end else begin : g_enabled

      always_ff @(posedge clk_i) begin
        if (wr_en_i) begin
          mem_q[wr_addr_i] <= wr_data_i;
        end
      end

    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // TILE GEOMETRY
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileDepth = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Tiles = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned Banks = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned FullAddrWidth = TileAddrWidth + BankWidth;
    localparam int unsigned PaddedWidth = Tiles * TileWidth;
    localparam int unsigned BankSlots = 2 ** BankWidth;
    localparam int unsigned LastDepth = DEPTH - (Banks - 1) * TileDepth;
    localparam bit SmallLast = (TileDepth == 128) && (LastDepth <= 64);  // remainder bank 64 deep

    logic [FullAddrWidth-1:0] rd_addr_full;
    logic [FullAddrWidth-1:0] wr_addr_full;
    logic [    BankWidth-1:0] rd_bank;
    logic [    BankWidth-1:0] wr_bank;
    logic [    BankWidth-1:0] rd_bank_q;
    logic [  PaddedWidth-1:0] wr_data_padded;
    logic [  PaddedWidth-1:0] bank_data      [BankSlots];
    logic [  PaddedWidth-1:0] rd_data_padded;

    assign rd_addr_full = FullAddrWidth'(rd_addr_i);
    assign wr_addr_full = FullAddrWidth'(wr_addr_i);
    assign rd_bank = rd_addr_full[FullAddrWidth-1-:BankWidth];
    assign wr_bank = wr_addr_full[FullAddrWidth-1-:BankWidth];
    assign wr_data_padded = PaddedWidth'(wr_data_i);

    // BANK SELECT
    // The bank of a read is kept for the cycle in which its data leaves the macros.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q <= '0;
      end else if (rd_en_i) begin
        rd_bank_q <= rd_bank;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_rd_en;
      logic bank_wr_en;

      assign bank_rd_en = rd_en_i && (rd_bank == BankWidth'(bank));
      assign bank_wr_en = wr_en_i && (wr_bank == BankWidth'(bank));

      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        if (TileDepth == 64 || (SmallLast && bank == Banks - 1)) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_addr_full[5:0]),
              .rdata_out(bank_data[bank][tile*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_addr_full[5:0]),
              .wdata_in (wr_data_padded[tile*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_addr_full[TileAddrWidth-1:0]),
              .rdata_out(bank_data[bank][tile*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_addr_full[TileAddrWidth-1:0]),
              .wdata_in (wr_data_padded[tile*TileWidth+:TileWidth]),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    // READ MUX
    for (genvar bank = Banks; bank < BankSlots; bank++) begin : g_no_bank
      assign bank_data[bank] = '0;
    end

    assign rd_data_padded = bank_data[rd_bank_q];
    assign rd_data_o = rd_data_padded[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rd_data_padded[PaddedWidth-1:WIDTH];
    end

  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(enables_known, {rd_en_i, wr_en_i})
  `ABT_ASSERT_IMPLY(rd_addr_known, rd_en_i, !$isunknown(rd_addr_i))
  `ABT_ASSERT_IMPLY(wr_addr_known, wr_en_i, !$isunknown(wr_addr_i))
  `ABT_ASSERT_IMPLY(rd_addr_in_range, rd_en_i, 32'(rd_addr_i) < DEPTH)
  `ABT_ASSERT_IMPLY(wr_addr_in_range, wr_en_i, 32'(wr_addr_i) < DEPTH)

endmodule

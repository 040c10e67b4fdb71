// Per-pair deskew buffers onto one receive strobe.
module abt_deskew
  import abt_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  timebase_t                             timebase_i,
    input  ctl_t                                  ctl_i,
    input  cfg_t                                  cfg_i,
    input  logic      [NUM_PAIRS-1:0][SOFT_W-1:0] soft_i,
    input  logic      [NUM_PAIRS-1:0][ PAM_W-1:0] code_i,
    input  logic                                  valid_i,
    output logic      [NUM_PAIRS-1:0][SOFT_W-1:0] soft_o,
    output logic      [NUM_PAIRS-1:0][ PAM_W-1:0] code_o,
    output logic                                  strobe_o,
    output logic                                  data_valid_o
);

  `include "abt_assert.svh"

  localparam int unsigned Depth = 32;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned WordW = SOFT_W + PAM_W;
  localparam int unsigned FillW = $clog2(Depth + 1);

  // DELAYS
  // A new delay is taken at the next block boundary. Until then the pair
  // keeps its old delay, and from then on its output steps to the new one.
  logic [NUM_PAIRS-1:0][AddrW-1:0] delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else if (timebase_i.blk_start) begin
      delay_q <= cfg_i.deskew_delay;
    end
  end

  // WRITE SIDE
  // Every symbol slot is written, in the cycle after its sym_en, where the equalizer shows
  // a new symbol. A slot without one, as before the equalizer is primed or across a pipeline
  // restart, writes zero. The strobe then counts symbols, and the PCS can measure the
  // receive latency by counting strobes.
  logic slot_q;
  logic [AddrW-1:0] wr_addr_q;
  logic [AddrW-1:0] last_addr_q;
  logic [FillW-1:0] fill_q;
  logic rd_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q      <= 1'b0;
      wr_addr_q   <= '0;
      last_addr_q <= '0;
      fill_q      <= '0;
      rd_en_q     <= 1'b0;
    end else begin
      slot_q  <= timebase_i.sym_en;
      rd_en_q <= slot_q;
      if (slot_q) begin
        wr_addr_q   <= wr_addr_q + 1'b1;
        last_addr_q <= wr_addr_q;
        if (fill_q != FillW'(Depth)) begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  // BUFFERS
  // The read follows the write by a cycle, so a delay of zero returns the
  // word just written and a delay of 31 reads a word in the cycle its slot
  // is rewritten, which the RAM returns as the old word.
  // The buffer has no reset, so a word not written since reset reads as zero
  // instead of passing on what the array held.
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair
    logic [AddrW-1:0] rd_addr;
    logic [WordW-1:0] rd_data;
    logic             written_q;  // word being read was written since reset

    assign rd_addr = last_addr_q - delay_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= 1'b0;
      end else if (rd_en_q) begin
        written_q <= fill_q > FillW'(delay_q[p]);
      end
    end

    abt_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(WordW)
    ) u_buffer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en_q),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data),
        .wr_en_i  (slot_q),
        .wr_addr_i(wr_addr_q),
        .wr_data_i(valid_i ? {soft_i[p], code_i[p]} : '0)
    );

    assign soft_o[p] = written_q ? rd_data[WordW-1-:SOFT_W] : '0;
    assign code_o[p] = written_q ? rd_data[PAM_W-1:0] : '0;
  end

  // STROBE AND DATA VALID
  logic full;
  logic data_ok_q;

  assign full = (fill_q == FillW'(Depth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_o     <= 1'b0;
      data_ok_q    <= 1'b0;
      data_valid_o <= 1'b0;
    end else begin
      strobe_o     <= rd_en_q;
      data_ok_q    <= full && (ctl_i.state == ST_DATA);
      data_valid_o <= data_ok_q;
    end
  end

  // UNUSED
  logic unused;
  assign unused = ^{timebase_i, ctl_i, cfg_i};

  // ASSERTIONS
  `ABT_ASSERT(a_fill_bounded, fill_q <= FillW'(Depth))
  `ABT_ASSERT_IMPLY(a_valid_in_slot, valid_i, slot_q)
  `ABT_ASSERT_NEXT(a_read_after_write, slot_q, rd_en_q)
  `ABT_ASSERT_NEXT(a_strobe_after_read, rd_en_q, strobe_o)
  `ABT_ASSERT_NEXT(a_no_strobe_without_read, !rd_en_q, !strobe_o)
  `ABT_ASSERT_NEXT(a_write_advances, slot_q, wr_addr_q == $past(wr_addr_q) + 1'b1)
  `ABT_ASSERT_NEXT(a_write_holds, !slot_q, $stable(wr_addr_q))
  `ABT_ASSERT_IMPLY(a_read_written, rd_en_q && data_ok_q, fill_q == FillW'(Depth))
  `ABT_ASSERT_KNOWN(a_control_known, {strobe_o, data_valid_o, fill_q})
  `ABT_ASSERT_IMPLY(a_strobe_data_known, strobe_o, !$isunknown({soft_o, code_o}))

endmodule

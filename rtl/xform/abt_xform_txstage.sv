// TX overlap-save window of every pair and the launch of the four TX FFTs.
`include "abt_assert.svh"

module abt_xform_txstage
  import abt_pkg::*;
  import abt_xform_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                             timebase_i,  // sym_en is not needed
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_PAIRS-1:0][DAC_W-1:0] tx_i,
    input  logic                                  tx_valid_i,
    output xf_stream_t [NUM_PAIRS-1:0]            fft_o
);

  localparam int unsigned Words = NUM_SLOTS / 2;  // sample pairs per block
  localparam int unsigned WordW = 2 * DAC_W;

  // SAMPLE COUNT
  // Sample i of block n is the i-th valid DAC code after block n starts.
  logic [CYCLE_W-1:0] count_q;
  logic [CYCLE_W-1:0] sample_idx;
  logic               sample_parity;

  assign sample_idx = timebase_i.blk_start ? '0 : count_q;
  assign sample_parity = timebase_i.epoch[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (tx_valid_i) begin
      count_q <= sample_idx + CYCLE_W'(1);
    end else if (timebase_i.blk_start) begin
      count_q <= '0;
    end
  end

  // INPUT REGISTER
  logic [NUM_PAIRS-1:0][DAC_W-1:0] tx_q;
  logic [NUM_PAIRS-1:0][DAC_W-1:0] even_q;
  logic                            tx_valid_q;
  logic [          5:0]            tx_idx_q;
  logic                            tx_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q  <= 1'b0;
      tx_idx_q    <= '0;
      tx_parity_q <= 1'b0;
    end else begin
      tx_valid_q  <= tx_valid_i && (sample_idx < CYCLE_W'(BLOCK_LEN));
      tx_idx_q    <= sample_idx[5:0];
      tx_parity_q <= sample_parity;
    end
  end

  always_ff @(posedge clk_i) begin
    tx_q <= tx_i;
    if (tx_valid_q && !tx_idx_q[0]) begin
      even_q <= tx_q;
    end
  end

  // LAUNCH
  // Reads start at a fixed block cycle, late enough that the newest word of the window has
  // been written before it is read.
  logic                   launch;
  logic                   reading_q;
  logic [            5:0] read_idx_q;
  logic                   read_parity_q;
  logic [TAG_EPOCH_W-1:0] read_epoch_q;

  assign launch = (timebase_i.rate == RATE_5G) ? (timebase_i.cycle == CYCLE_W'(TX_READ_5G))
                                                : (timebase_i.cycle == CYCLE_W'(TX_READ_2G5));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q     <= 1'b0;
      read_idx_q    <= '0;
      read_parity_q <= 1'b0;
      read_epoch_q  <= '0;
    end else if (flush_i) begin
      reading_q <= 1'b0;
    end else if (launch) begin
      reading_q     <= 1'b1;
      read_idx_q    <= '0;
      read_parity_q <= timebase_i.epoch[0];
      read_epoch_q  <= timebase_i.epoch[TAG_EPOCH_W-1:0];
    end else if (reading_q) begin
      read_idx_q <= read_idx_q + 6'd1;
      if (read_idx_q == 6'(NUM_SLOTS - 1)) begin
        reading_q <= 1'b0;
      end
    end
  end

  // The first half of the window is the previous block, the second half the launch block.
  logic [5:0] rd_addr;
  logic [5:0] wr_addr;

  assign rd_addr = read_idx_q[5] ? {read_parity_q, read_idx_q[4:0]}
                                 : {~read_parity_q, read_idx_q[4:0]};
  assign wr_addr = {tx_parity_q, tx_idx_q[5:1]};

  // WINDOW STORE
  logic [NUM_PAIRS-1:0][WordW-1:0] rd_word;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    abt_ram_1r1w #(
        .DEPTH(2 * Words),
        .WIDTH(WordW),
        .GATED(1'b1)
    ) u_window (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (reading_q),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_word[pair]),
        .wr_en_i  (tx_valid_q && tx_idx_q[0]),
        .wr_addr_i(wr_addr),
        .wr_data_i({even_q[pair], tx_q[pair]})
    );
  end

  // WRITTEN HALVES
  // A half of the window that has never been written since reset reads as zero, so the first
  // spectrum after reset is defined.
  logic [1:0] written_q;
  logic       out_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q  <= '0;
      out_zero_q <= 1'b0;
    end else begin
      if (tx_valid_q && tx_idx_q[0]) begin
        written_q[tx_parity_q] <= 1'b1;
      end
      out_zero_q <= !written_q[rd_addr[5]];
    end
  end

  // STREAM
  logic                   out_valid_q;
  logic [            5:0] out_idx_q;
  logic [TAG_EPOCH_W-1:0] out_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      out_epoch_q <= '0;
    end else begin
      out_valid_q <= reading_q;
      out_idx_q   <= read_idx_q;
      out_epoch_q <= read_epoch_q;
    end
  end

  always_comb begin
    fft_o = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fft_o[pair].valid = out_valid_q;
      fft_o[pair].first = out_valid_q && (out_idx_q == '0);
      fft_o[pair].last  = out_valid_q && (out_idx_q == 6'(NUM_SLOTS - 1));
      fft_o[pair].idx   = out_idx_q;
      if (!out_zero_q) begin
        fft_o[pair].data.re = XF_W'(signed'(rd_word[pair][WordW-1-:DAC_W])) <<< TX_SHIFT;
        fft_o[pair].data.im = XF_W'(signed'(rd_word[pair][DAC_W-1:0])) <<< TX_SHIFT;
      end
      fft_o[pair].exp       = XF_EXP_W'(TX_EXP);
      fft_o[pair].tag.kind  = XF_TX_FFT;
      fft_o[pair].tag.pair  = PAIR_W'(pair);
      fft_o[pair].tag.part  = '0;
      fft_o[pair].tag.epoch = out_epoch_q;
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(control_known, {tx_valid_i, reading_q, out_valid_q})
  `ABT_ASSERT_IMPLY(block_not_overfilled, tx_valid_i, sample_idx < CYCLE_W'(BLOCK_LEN))
  `ABT_ASSERT_IMPLY(launch_after_read, launch && !flush_i,
                    !reading_q || read_idx_q == 6'(NUM_SLOTS - 1))

endmodule

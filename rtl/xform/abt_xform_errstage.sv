// Error block staging with block normalization and the launch of the four error FFTs.
`include "abt_assert.svh"

module abt_xform_errstage
  import abt_pkg::*;
  import abt_xform_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                               timebase_i,   // only the rate is used
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  NUM_PAIRS-1:0][ERR_W-1:0] err_i,
    input  logic                                    err_valid_i,
    input  logic                                    err_first_i,
    input  logic       [TAG_EPOCH_W-1:0]            err_epoch_i,
    output xf_stream_t [  NUM_PAIRS-1:0]            fft_o
);

  localparam int unsigned Words = NUM_SLOTS / 2;
  localparam int unsigned WordW = 2 * ERR_W;
  localparam int unsigned ShiftW = $clog2(ERR_W);
  localparam int unsigned DelayW = $clog2(ERR_READ_2G5 + 1);

  `ABT_STATIC_ASSERT(ERR_W == XF_W, "error samples enter the stream word unshifted")

  // SAMPLE COUNT
  logic [CYCLE_W-1:0] count_q;
  logic [CYCLE_W-1:0] sample_idx;

  assign sample_idx = err_first_i ? '0 : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CYCLE_W'(BLOCK_LEN);
    end else if (flush_i) begin
      count_q <= CYCLE_W'(BLOCK_LEN);
    end else if (err_valid_i && (sample_idx < CYCLE_W'(BLOCK_LEN))) begin
      count_q <= sample_idx + CYCLE_W'(1);
    end
  end

  // INPUT REGISTER
  logic [NUM_PAIRS-1:0][ERR_W-1:0] err_q;
  logic [NUM_PAIRS-1:0][ERR_W-1:0] even_q;
  logic                            err_valid_q;
  logic [          5:0]            err_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_idx_q   <= '0;
    end else begin
      err_valid_q <= err_valid_i && (sample_idx < CYCLE_W'(BLOCK_LEN));
      err_idx_q   <= sample_idx[5:0];
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_i;
    if (err_valid_q && !err_idx_q[0]) begin
      even_q <= err_q;
    end
  end

  // BLOCK NORMALIZATION
  // Each block is shifted left by the sign bits that every sample of the previous block had
  // to spare, less a headroom bit, and saturates if it grew further. After reset or a
  // restart there is no previous block, and the first block is taken unshifted.
  logic [NUM_PAIRS-1:0][ ERR_W-2:0] spread_q;
  logic [NUM_PAIRS-1:0][ShiftW-1:0] shift_q;

  function automatic logic [ERR_W-2:0] spread(logic [ERR_W-1:0] value);
    return value[ERR_W-2:0] ^ {(ERR_W - 1) {value[ERR_W-1]}};
  endfunction

  function automatic logic [ShiftW-1:0] spare_bits(logic [ERR_W-2:0] value);
    logic [ShiftW-1:0] count;
    count = ShiftW'(ERR_W - 1);
    for (int bit_idx = 0; bit_idx < ERR_W - 1; bit_idx++) begin
      if (value[bit_idx]) begin
        count = ShiftW'(ERR_W - 2 - bit_idx);
      end
    end
    return count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spread_q <= '1;
      shift_q  <= '0;
    end else if (flush_i) begin
      spread_q <= '1;
      shift_q  <= '0;
    end else if (err_valid_i) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (err_first_i) begin
          logic [ShiftW-1:0] spare;
          spare = spare_bits(spread_q[pair]);
          shift_q[pair]  <= (spare > ShiftW'(ERR_HEADROOM)) ? spare - ShiftW'(ERR_HEADROOM) : '0;
          spread_q[pair] <= spread(err_i[pair]);
        end else begin
          spread_q[pair] <= spread_q[pair] | spread(err_i[pair]);
        end
      end
    end
  end

  // LAUNCH
  logic                               wait_q;
  logic [     DelayW-1:0]             wait_count_q;
  logic [TAG_EPOCH_W-1:0]             block_epoch_q;
  logic                               reading_q;
  logic [            5:0]             read_idx_q;
  logic [TAG_EPOCH_W-1:0]             read_epoch_q;
  logic [  NUM_PAIRS-1:0][ShiftW-1:0] read_shift_q;
  logic [     DelayW-1:0]             launch_delay;

  assign launch_delay = (timebase_i.rate == RATE_5G) ? DelayW'(ERR_READ_5G - 1)
                                                      : DelayW'(ERR_READ_2G5 - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q        <= 1'b0;
      wait_count_q  <= '0;
      block_epoch_q <= '0;
      reading_q     <= 1'b0;
      read_idx_q    <= '0;
      read_epoch_q  <= '0;
      read_shift_q  <= '0;
    end else if (flush_i) begin
      wait_q    <= 1'b0;
      reading_q <= 1'b0;
    end else begin
      if (err_valid_i && err_first_i) begin
        wait_q        <= 1'b1;
        wait_count_q  <= launch_delay;
        block_epoch_q <= err_epoch_i;
      end else if (wait_q) begin
        wait_count_q <= wait_count_q - DelayW'(1);
        if (wait_count_q == '0) begin
          wait_q <= 1'b0;
        end
      end

      if (wait_q && (wait_count_q == '0)) begin
        reading_q    <= 1'b1;
        read_idx_q   <= '0;
        read_epoch_q <= block_epoch_q;
        read_shift_q <= shift_q;
      end else if (reading_q) begin
        read_idx_q <= read_idx_q + 6'd1;
        if (read_idx_q == 6'(NUM_SLOTS - 1)) begin
          reading_q <= 1'b0;
        end
      end
    end
  end

  // ERROR STORE
  // One block is enough at both rates: word j of a block is read before the next block
  // writes it.
  logic [NUM_PAIRS-1:0][WordW-1:0] rd_word;
  logic                            rd_en;

  assign rd_en = reading_q && read_idx_q[5];

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_pair
    abt_ram_1r1w #(
        .DEPTH(Words),
        .WIDTH(WordW),
        .GATED(1'b1)
    ) u_store (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en),
        .rd_addr_i(read_idx_q[4:0]),
        .rd_data_o(rd_word[pair]),
        .wr_en_i  (err_valid_q && err_idx_q[0]),
        .wr_addr_i(err_idx_q[5:1]),
        .wr_data_i({even_q[pair], err_q[pair]})
    );
  end

  // STREAM
  // The first 32 points are the zero half of the overlap-save window.
  localparam logic signed [XF_W-1:0] OutMax = {1'b0, {(XF_W - 1) {1'b1}}};
  localparam logic signed [XF_W-1:0] OutMin = {1'b1, {(XF_W - 1) {1'b0}}};

  function automatic logic signed [XF_W-1:0] normalize(logic signed [ERR_W-1:0] value,
                                                       logic [ShiftW-1:0] shift);
    logic signed [2*XF_W-1:0] wide;
    wide = (2 * XF_W)'(value) <<< shift;
    if (wide > (2 * XF_W)'(OutMax)) begin
      return OutMax;
    end
    if (wide < (2 * XF_W)'(OutMin)) begin
      return OutMin;
    end
    return wide[XF_W-1:0];
  endfunction

  logic                               out_valid_q;
  logic [            5:0]             out_idx_q;
  logic [TAG_EPOCH_W-1:0]             out_epoch_q;
  logic [  NUM_PAIRS-1:0][ShiftW-1:0] out_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_idx_q   <= '0;
      out_epoch_q <= '0;
      out_shift_q <= '0;
    end else begin
      out_valid_q <= reading_q;
      out_idx_q   <= read_idx_q;
      out_epoch_q <= read_epoch_q;
      out_shift_q <= read_shift_q;
    end
  end

  always_comb begin
    fft_o = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      fft_o[pair].valid = out_valid_q;
      fft_o[pair].first = out_valid_q && (out_idx_q == '0);
      fft_o[pair].last  = out_valid_q && (out_idx_q == 6'(NUM_SLOTS - 1));
      fft_o[pair].idx   = out_idx_q;
      if (out_idx_q[5]) begin
        fft_o[pair].data.re = normalize(rd_word[pair][WordW-1-:ERR_W], out_shift_q[pair]);
        fft_o[pair].data.im = normalize(rd_word[pair][ERR_W-1:0], out_shift_q[pair]);
      end
      fft_o[pair].exp       = -XF_EXP_W'(out_shift_q[pair]);
      fft_o[pair].tag.kind  = XF_ERR_FFT;
      fft_o[pair].tag.pair  = PAIR_W'(pair);
      fft_o[pair].tag.part  = '0;
      fft_o[pair].tag.epoch = out_epoch_q;
    end
  end

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(control_known, {err_valid_i, err_first_i, reading_q, out_valid_q})
  `ABT_ASSERT_IMPLY(first_is_valid, err_first_i, err_valid_i)
  `ABT_ASSERT_IMPLY(block_complete, err_valid_i && err_first_i && !flush_i,
                    count_q == CYCLE_W'(BLOCK_LEN))
  `ABT_ASSERT_IMPLY(no_launch_overlap, wait_q && (wait_count_q == '0),
                    !reading_q || (read_idx_q == 6'(NUM_SLOTS - 1)))

endmodule

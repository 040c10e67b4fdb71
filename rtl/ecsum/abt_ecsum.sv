// Receive alignment, echo and NEXT subtraction and error block assembly.
`include "abt_assert.svh"

module abt_ecsum
  import abt_pkg::*;
  import abt_xform_pkg::*;
  import abt_xform_tables_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Only err_src, pipe_restart and some time base fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                               timebase_i,
    input  ctl_t                                    ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  NUM_PAIRS-1:0][ RX_W-1:0] rx_i,
    input  logic                                    rx_valid_i,
    input  xf_stream_t [  NUM_PAIRS-1:0]            echo_est_i,
    input  logic       [  NUM_PAIRS-1:0][  R_W-1:0] dc_fine_i,
    output logic       [  NUM_PAIRS-1:0][  R_W-1:0] r_o,
    output logic                                    r_valid_o,
    input  logic       [  NUM_PAIRS-1:0][ERR_W-1:0] slicer_err_i,
    input  logic                                    slicer_err_valid_i,
    output logic       [  NUM_PAIRS-1:0][ERR_W-1:0] err_o,
    output logic                                    err_valid_o,
    output logic                                    err_first_o,
    output logic       [TAG_EPOCH_W-1:0]            err_epoch_o
);

  localparam int unsigned AlignDepth = ALIGN_BLOCKS * BLOCK_LEN;
  localparam int unsigned AlignAddrW = $clog2(AlignDepth);
  localparam int unsigned SlotW = $clog2(ALIGN_BLOCKS);
  localparam int unsigned RxWordW = NUM_PAIRS * RX_W;

  `ABT_STATIC_ASSERT(SLICER_LAG > 1, "slicer lag out of range")
  `ABT_STATIC_ASSERT(ERR_W == R_W, "training error is r itself", gen_error_width_check)

  typedef struct packed {
    logic [TAG_EPOCH_W-1:0] epoch;
    logic [5:0]             idx;
    logic [RxWordW-1:0]     rx;
  } align_word_t;

  // Slot a number of blocks back, modulo ALIGN_BLOCKS, with one compare and no divider.
  function automatic logic [SlotW-1:0] slot_back(logic [SlotW-1:0] slot, int unsigned blocks);
    return (int'(slot) >= int'(blocks)) ? SlotW'(int'(slot) - int'(blocks))
                                        : SlotW'(int'(slot) + ALIGN_BLOCKS - int'(blocks));
  endfunction

  // RECEIVE WRITE
  // Sample i of block n is the i-th valid sample after block n starts. Block slots rotate
  // through the buffer modulo ALIGN_BLOCKS.
  logic [ CYCLE_W-1:0]                  rx_count_q;
  logic [ CYCLE_W-1:0]                  rx_idx;
  logic [   SlotW-1:0]                  block_slot_q;
  logic [2**SlotW-1:0]                  slot_valid_q;  // unused slots stay clear
  logic [2**SlotW-1:0][TAG_EPOCH_W-1:0] slot_epoch_q;
  logic                                 rx_write;
  logic [   SlotW-1:0]                  write_slot;

  assign rx_idx   = timebase_i.blk_start ? '0 : rx_count_q;
  assign rx_write = rx_valid_i && (rx_idx < CYCLE_W'(BLOCK_LEN));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_count_q   <= '0;
      block_slot_q <= '0;
      slot_valid_q <= '0;
      slot_epoch_q <= '0;
    end else begin
      if (rx_valid_i) begin
        rx_count_q <= rx_idx + CYCLE_W'(1);
      end else if (timebase_i.blk_start) begin
        rx_count_q <= '0;
      end
      if (timebase_i.blk_start) begin
        block_slot_q <= (block_slot_q == SlotW'(ALIGN_BLOCKS - 1)) ? '0 : block_slot_q + 1'b1;
      end
      if (rx_write && (rx_idx == '0)) begin
        slot_valid_q[write_slot] <= 1'b1;
        slot_epoch_q[write_slot] <= timebase_i.epoch[TAG_EPOCH_W-1:0];
      end
    end
  end

  align_word_t                  write_word;
  logic        [AlignAddrW-1:0] write_addr;

  assign write_slot = timebase_i.blk_start ? slot_back(
      block_slot_q, ALIGN_BLOCKS - 1
  ) : block_slot_q;
  assign write_addr = {write_slot, rx_idx[5:0]};
  assign write_word.epoch = timebase_i.epoch[TAG_EPOCH_W-1:0];
  assign write_word.idx = rx_idx[5:0];
  assign write_word.rx = rx_i;

  // REPLAY
  // A block is read back at a fixed phase, once its echo estimate has arrived.
  logic                   replay_start;
  logic                   replaying_q;
  logic [            5:0] replay_idx_q;
  logic                   replay_step;
  logic                   step_q;
  logic [      SlotW-1:0] replay_slot_q;
  logic [TAG_EPOCH_W-1:0] replay_epoch_q;
  logic                   replay_ok_q;
  logic [      SlotW-1:0] start_slot;
  logic [TAG_EPOCH_W-1:0] start_epoch;

  assign replay_start = (timebase_i.rate == RATE_5G)
      ? (timebase_i.cycle == CYCLE_W'(EST_CYCLE_5G))
      : (timebase_i.cycle == CYCLE_W'(EST_CYCLE_2G5));
  assign replay_step = replaying_q && ((timebase_i.rate == RATE_5G) || step_q);
  assign start_slot = slot_back(
      block_slot_q, (timebase_i.rate == RATE_5G) ? EST_BLOCKS_5G : EST_BLOCKS_2G5
  );
  assign start_epoch = timebase_i.epoch[TAG_EPOCH_W-1:0]
      - TAG_EPOCH_W'((timebase_i.rate == RATE_5G) ? EST_BLOCKS_5G : EST_BLOCKS_2G5);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replaying_q    <= 1'b0;
      replay_idx_q   <= '0;
      step_q         <= 1'b0;
      replay_slot_q  <= '0;
      replay_epoch_q <= '0;
      replay_ok_q    <= 1'b0;
    end else begin
      step_q <= ~step_q;
      if (ctl_i.pipe_restart) begin
        replaying_q <= 1'b0;
      end else if (replay_start) begin
        // The slot is checked here, because the next block in the same slot starts to
        // overwrite it before the replay ends.
        replaying_q    <= 1'b1;
        replay_idx_q   <= '0;
        step_q         <= 1'b1;
        replay_slot_q  <= start_slot;
        replay_epoch_q <= start_epoch;
        replay_ok_q    <= slot_valid_q[start_slot] && (slot_epoch_q[start_slot] == start_epoch);
      end else if (replay_step) begin
        replay_idx_q <= replay_idx_q + 6'd1;
        if (replay_idx_q == 6'(BLOCK_LEN - 1)) begin
          replaying_q <= 1'b0;
        end
      end
    end
  end

  // ALIGNMENT BUFFER
  logic        [$bits(align_word_t)-1:0] read_bits;
  align_word_t                           read_word;

  abt_ram_1r1w #(
      .DEPTH(AlignDepth),
      .WIDTH($bits(align_word_t))
  ) u_align (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (replay_step),
      .rd_addr_i({replay_slot_q, replay_idx_q}),
      .rd_data_o(read_bits),
      .wr_en_i  (rx_write),
      .wr_addr_i(write_addr),
      .wr_data_i(write_word)
  );

  assign read_word = align_word_t'(read_bits);

  // ESTIMATE STORE
  // Two blocks per pair, selected by the estimate's epoch parity.
  logic [          1:0]                                half_valid_q;
  logic [          1:0][TAG_EPOCH_W-1:0]               half_epoch_q;
  logic [          1:0][  NUM_PAIRS-1:0][XF_EXP_W-1:0] half_exp_q;
  logic [NUM_PAIRS-1:0][     2*XF_W-1:0]               est_word;
  logic                                                est_write;
  logic                                                est_parity;

  // RESTART FENCE
  // The filter bank finishes the sweep it is in when the pipeline restarts, and the transform
  // unit starts its output IFFT afterwards, so estimates of blocks that started before the
  // restart still arrive on the old rate's schedule. They are dropped here, because the new
  // rate reads those blocks back at other cycles and keeps its points at other addresses. The
  // fence is lifted seven blocks on, later than any estimate is in flight and soon enough that
  // epochs modulo 16 still tell the two sides apart.
  localparam int unsigned FenceBlocks = 2 ** (TAG_EPOCH_W - 1);

  logic                   fence_q;
  logic [TAG_EPOCH_W-1:0] fence_epoch_q;  // first block that started at or after the restart
  logic [TAG_EPOCH_W-1:0] est_age;
  logic [TAG_EPOCH_W-1:0] fence_age;
  logic                   est_stale;

  assign est_age   = echo_est_i[0].tag.epoch - fence_epoch_q;
  assign fence_age = timebase_i.epoch[TAG_EPOCH_W-1:0] - fence_epoch_q;
  assign est_stale = ctl_i.pipe_restart || (fence_q && est_age[TAG_EPOCH_W-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q       <= 1'b0;
      fence_epoch_q <= '0;
    end else if (ctl_i.pipe_restart) begin
      fence_q <= 1'b1;
      fence_epoch_q <= timebase_i.epoch[TAG_EPOCH_W-1:0]
          + TAG_EPOCH_W'(timebase_i.blk_start ? 0 : 1);
    end else if (timebase_i.blk_start && (fence_age == TAG_EPOCH_W'(FenceBlocks - 1))) begin
      fence_q <= 1'b0;
    end
  end

  assign est_write  = echo_est_i[0].valid && (echo_est_i[0].tag.kind == XF_OUT_IFFT) && !est_stale;
  assign est_parity = echo_est_i[0].tag.epoch[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_valid_q <= '0;
      half_epoch_q <= '0;
      half_exp_q   <= '0;
    end else if (ctl_i.pipe_restart) begin
      half_valid_q <= '0;
    end else if (est_write && echo_est_i[0].first) begin
      half_valid_q[est_parity] <= 1'b1;
      half_epoch_q[est_parity] <= echo_est_i[0].tag.epoch;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        half_exp_q[est_parity][pair] <= echo_est_i[pair].exp;
      end
    end
  end

  // The store holds fewer words than two blocks. Each point of each epoch parity has a
  // fixed address from the generated tables, shared only with points whose lifetimes
  // never overlap its own.
  localparam int unsigned EstAddrW = $clog2(EST_DEPTH);

  logic [EstAddrW-1:0] est_wr_addr;
  logic [EstAddrW-1:0] est_rd_addr;

  function automatic logic [EstAddrW-1:0] est_addr(rate_e rate, logic parity, logic [4:0] point);
    return EstAddrW'((rate == RATE_5G) ? EST_ADDR_5G[{parity, point}]
                                       : EST_ADDR_2G5[{parity, point}]);
  endfunction

  assign est_wr_addr = est_addr(timebase_i.rate, est_parity, echo_est_i[0].idx[4:0]);
  assign est_rd_addr = est_addr(timebase_i.rate, replay_epoch_q[0], replay_idx_q[5:1]);

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_est
    abt_ram_1r1w #(
        .DEPTH(EST_DEPTH),
        .WIDTH(2 * XF_W),
        .GATED(1'b1)
    ) u_est (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (replay_step),
        .rd_addr_i(est_rd_addr),
        .rd_data_o(est_word[pair]),
        .wr_en_i  (est_write),
        .wr_addr_i(est_wr_addr),
        .wr_data_i(echo_est_i[pair].data)
    );
  end

  // STAGE 1: SELECT AND SCALE THE ESTIMATE
  // The estimate is data * 2^exp ADC LSB. In s11.4 that is a shift by exp + 4, rounded half
  // up when it goes right and saturated when it goes left.
  localparam int unsigned WideW = R_W + XF_W + 2 ** (XF_EXP_W - 1) + R_FRAC;
  localparam logic signed [R_W-1:0] RMax = {1'b0, {(R_W - 1) {1'b1}}};
  localparam logic signed [R_W-1:0] RMin = {1'b1, {(R_W - 1) {1'b0}}};

  function automatic logic signed [R_W-1:0] saturate(logic signed [WideW-1:0] value);
    if (value > WideW'(RMax)) begin
      return RMax;
    end
    if (value < WideW'(RMin)) begin
      return RMin;
    end
    return value[R_W-1:0];
  endfunction

  function automatic logic signed [R_W-1:0] scale(logic signed [XF_W-1:0] value,
                                                  logic signed [XF_EXP_W-1:0] exp);
    logic signed [WideW-1:0] wide;
    int shift;
    shift = int'(exp) + int'(R_FRAC);
    wide  = WideW'(value);
    if (shift >= 0) begin
      wide = wide <<< shift;
    end else begin
      wide = (wide + (WideW'(1) <<< (-shift - 1))) >>> (-shift);
    end
    return saturate(wide);
  endfunction

  logic                            sample_q;
  logic                            sample_ok_q;
  logic                            sample_odd_q;
  logic [TAG_EPOCH_W-1:0]          sample_epoch_q;
  logic                            est_ok;
  logic                            rx_ok;
  logic [  NUM_PAIRS-1:0][R_W-1:0] est_scaled_q;
  logic [    RxWordW-1:0]          rx_q;
  logic                            stage1_valid_q;
  logic                            stage1_first_q;
  logic [TAG_EPOCH_W-1:0]          stage1_epoch_q;
  logic [            5:0]          sample_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q       <= 1'b0;
      sample_ok_q    <= 1'b0;
      sample_odd_q   <= 1'b0;
      sample_epoch_q <= '0;
      sample_idx_q   <= '0;
    end else begin
      sample_q       <= replay_step && !ctl_i.pipe_restart;
      sample_ok_q    <= replay_ok_q;
      sample_odd_q   <= replay_idx_q[0];
      sample_epoch_q <= replay_epoch_q;
      sample_idx_q   <= replay_idx_q;
    end
  end

  // The slot check comes first so that a word of a block still being written is never
  // looked at.
  assign rx_ok = sample_ok_q && (read_word.epoch == sample_epoch_q)
      && (read_word.idx == sample_idx_q);
  assign est_ok = half_valid_q[sample_epoch_q[0]]
      && (half_epoch_q[sample_epoch_q[0]] == sample_epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_first_q <= 1'b0;
      stage1_epoch_q <= '0;
    end else begin
      stage1_valid_q <= sample_q && rx_ok && !ctl_i.pipe_restart;
      stage1_first_q <= sample_q && (sample_idx_q == '0);
      stage1_epoch_q <= sample_epoch_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rx_q <= read_word.rx;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      logic signed [XF_W-1:0] est_value;
      est_value = sample_odd_q ? est_word[pair][XF_W-1:0] : est_word[pair][2*XF_W-1:XF_W];
      est_scaled_q[pair] <= est_ok ? scale(est_value, half_exp_q[sample_epoch_q[0]][pair]) : '0;
    end
  end

  // A pipeline restart also drops the samples already in these stages, because the rate
  // may change with it and a late sample would leave outside a symbol cycle.

  // STAGE 2: SUBTRACT
  localparam int unsigned DiffW = R_W + 2;

  logic [  NUM_PAIRS-1:0][R_W-1:0] r_q;
  logic                            r_valid_q;
  logic                            r_first_q;
  logic [TAG_EPOCH_W-1:0]          r_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_first_q <= 1'b0;
      r_epoch_q <= '0;
    end else begin
      r_valid_q <= stage1_valid_q && !ctl_i.pipe_restart;
      r_first_q <= stage1_valid_q && stage1_first_q;
      r_epoch_q <= stage1_epoch_q;
    end
  end

  // The converter interface samples r in every symbol, valid or not, so r is reset and loaded
  // only with valid samples to keep unwritten alignment words from reaching it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else if (stage1_valid_q) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        logic signed [DiffW-1:0] diff;
        diff = (DiffW'(signed'(rx_q[pair*RX_W+:RX_W])) <<< R_FRAC)
            - DiffW'(signed'(est_scaled_q[pair])) - DiffW'(signed'(dc_fine_i[pair]));
        if (diff > DiffW'(RMax)) begin
          r_q[pair] <= RMax;
        end else if (diff < DiffW'(RMin)) begin
          r_q[pair] <= RMin;
        end else begin
          r_q[pair] <= diff[R_W-1:0];
        end
      end
    end
  end

  assign r_o = r_q;
  assign r_valid_o = r_valid_q;

  // ERROR DELAY
  // The training error waits SLICER_LAG samples to leave in step with the slicer error.
  localparam int unsigned LagAddrW = $clog2(SLICER_LAG);
  localparam int unsigned LagTop = 2 ** (LagAddrW - 1);  // first word with the top index bit

  typedef struct packed {
    logic                          first;
    logic [TAG_EPOCH_W-1:0]        epoch;
    logic [NUM_PAIRS-1:0][R_W-1:0] r;
  } lag_word_t;

  logic      [         LagAddrW-1:0] lag_wr_q;
  logic      [       SLICER_LAG-1:0] lag_filled_q;
  logic      [$bits(lag_word_t)-1:0] lag_bits;
  lag_word_t                         lag_word;
  lag_word_t                         lag_in;
  logic      [         LagAddrW-1:0] lag_rd;

  assign lag_in.first = r_first_q;
  assign lag_in.epoch = r_epoch_q;
  assign lag_in.r     = r_q;
  // A word is read as it is overwritten. An index past the line folds onto its last words.
  assign lag_rd       = lag_wr_q[LagAddrW-1] ? (lag_wr_q & LagAddrW'(SLICER_LAG - 1)) : lag_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_wr_q     <= '0;
      lag_filled_q <= '0;
    end else if (ctl_i.pipe_restart) begin
      lag_filled_q <= '0;
    end else if (r_valid_q) begin
      lag_wr_q               <= (lag_wr_q == LagAddrW'(SLICER_LAG - 1)) ? '0 : lag_wr_q + 1'b1;
      lag_filled_q[lag_wr_q] <= 1'b1;
    end
  end

  abt_ram_1r1w #(
      .DEPTH(SLICER_LAG),
      .WIDTH($bits(lag_word_t)),
      .GATED(1'b1)
  ) u_lag (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (r_valid_q),
      .rd_addr_i(lag_rd),
      .rd_data_o(lag_bits),
      .wr_en_i  (r_valid_q),
      .wr_addr_i(lag_wr_q),
      .wr_data_i(lag_in)
  );

  assign lag_word = lag_word_t'(lag_bits);

  // ERROR OUTPUT
  logic [NUM_PAIRS-1:0][ERR_W-1:0] slicer_q;
  logic                            lag_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slicer_q <= '0;
    end else if (slicer_err_valid_i) begin
      slicer_q <= slicer_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_read_q <= 1'b0;
    end else begin
      lag_read_q <= r_valid_q && lag_filled_q[lag_rd];
    end
  end

  always_comb begin
    err_valid_o = lag_read_q;
    err_first_o = lag_read_q && lag_word.first;
    err_epoch_o = lag_read_q ? lag_word.epoch : '0;
    err_o       = '0;
    if (lag_read_q) begin
      err_o = (ctl_i.err_src == ERR_SLICER) ? slicer_q : lag_word.r;
    end
  end

  // ASSERTIONS
  `ABT_STATIC_ASSERT(((SLICER_LAG - LagTop) & (SLICER_LAG - LagTop - 1)) == 0,
                     "lag line must end on a power of two past its top index bit",
                     gen_lag_fold_check)
  `ABT_ASSERT_KNOWN(control_known, {r_valid_o, err_valid_o, err_first_o, replaying_q})
  `ABT_ASSERT_KNOWN(output_known, r_o)
  `ABT_ASSERT_KNOWN(error_known, err_o)
  logic estimates_aligned;

  assign estimates_aligned = echo_est_i[1].valid && echo_est_i[2].valid && echo_est_i[3].valid
      && (echo_est_i[1].idx == echo_est_i[0].idx);

  `ABT_ASSERT_IMPLY(estimates_in_step, echo_est_i[0].valid, estimates_aligned)
  `ABT_ASSERT_IMPLY(estimate_in_time,
                    est_write && echo_est_i[0].first && replaying_q && !ctl_i.pipe_restart,
                    replay_epoch_q != echo_est_i[0].tag.epoch)
  `ABT_ASSERT_IMPLY(replay_not_overrun, replay_start && !ctl_i.pipe_restart,
                    !replaying_q || (replay_idx_q == 6'(BLOCK_LEN - 1)))

endmodule

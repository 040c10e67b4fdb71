// Snapshot store for fast retrain.
`include "abt_assert.svh"

module abt_snap
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  timebase_t                                                       timebase_i,
    input  ctl_t                                                            ctl_i,
    input  cfg_t                                                            cfg_i,
    input  logic                                                            capture_i,
    input  logic                                                            restore_i,
    input  logic                                                            abort_i,
    output logic                                                            busy_o,
    output logic                                                            valid_o,
    output logic                                                            done_o,
    output logic                                                            swept_o,
    output logic                                                            pass_o,
    output logic                                                            refuse_o,
    output logic        [      NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_ref_o,
    input  logic                                                            win_req_i,
    input  logic                                                            win_we_i,
    input  logic        [    SNAP_ADDR_W-1:0]                               win_addr_i,
    input  logic        [     APB_DATA_W-1:0]                               win_wdata_i,
    output logic                                                            win_ack_o,
    output logic        [     APB_DATA_W-1:0]                               win_rdata_o,
    output logic                                                            win_err_o,
    output snap_job_t                                                       job_o,
    input  xf_stream_t                                                      cap_i,
    output xf_stream_t  [NUM_RES_STREAMS-1:0]                               res_o,
    input  logic        [      NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_i,
    input  logic signed [         FREQ_W-1:0]                               freq_i,
    input  logic        [      NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_gain_i,
    input  logic        [      NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_i,
    input  logic        [      NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_lt_i,
    output logic                                                            ffe_load_o,
    output logic        [      NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps_o,
    output logic                                                            freq_load_o,
    output logic signed [         FREQ_W-1:0]                               freq_load_value_o,
    output logic                                                            conv_load_o,
    output logic        [      NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_load_gain_o,
    output logic        [      NUM_PAIRS-1:0][    DC_W-1:0]                 dc_load_o
);

  localparam int unsigned WordW = 3;  // word index bits per row in the window
  localparam int unsigned RowWords = (ROW_W + APB_DATA_W - 1) / APB_DATA_W;

  typedef enum logic {
    WinIdle,
    WinAccess
  } win_state_e;

  logic                                                       block_last;
  logic                                                       capture_go;
  logic                                                       restore_go;
  logic                                                       engine_busy;
  logic                                                       valid_q;
  logic        [ NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_ref_q;

  // ENGINES
  logic                                                       cap_busy;
  logic                                                       cap_crc_owner;
  logic                                                       cap_done;
  logic                                                       cap_success;
  logic                                                       cap_we;
  logic        [ROW_ADDR_W-1:0]                               cap_addr;
  row_t                                                       cap_wdata;
  logic        [          15:0]                               cap_crc_seed;
  row_t                                                       cap_crc_row;
  snap_job_t                                                  cap_job;
  logic        [ NUM_PAIRS-1:0][   MSE_W-1:0]                 cap_mse_ref;

  logic                                                       ver_busy;
  logic                                                       ver_pass;
  logic                                                       ver_refuse;
  logic                                                       ver_en;
  logic        [ROW_ADDR_W-1:0]                               ver_addr;
  logic        [          15:0]                               ver_crc_seed;
  row_t                                                       ver_crc_row;
  logic        [ NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ver_ffe;
  logic        [ NUM_PAIRS-1:0][   AGC_W-1:0]                 ver_agc;
  logic        [ NUM_PAIRS-1:0][    DC_W-1:0]                 ver_dc;
  logic        [ NUM_PAIRS-1:0][   MSE_W-1:0]                 ver_mse;
  logic signed [    FREQ_W-1:0]                               ver_freq;

  logic                                                       load_busy;
  logic                                                       load_done;
  logic                                                       load_en;
  logic        [ROW_ADDR_W-1:0]                               load_addr;
  snap_job_t                                                  load_job;

  logic        [          15:0]                               crc_seed;
  logic        [          15:0]                               crc_result;
  row_t                                                       crc_row;

  // RAM PORT
  logic                                                       ram_en;
  logic                                                       ram_we;
  logic        [ROW_ADDR_W-1:0]                               ram_addr;
  row_t                                                       ram_wdata;
  row_t                                                       ram_rdata;

  // WINDOW
  win_state_e                                                 win_state_q;
  logic                                                       win_req_low_q;
  logic                                                       win_accept;
  logic                                                       win_we_q;
  logic        [ROW_ADDR_W-1:0]                               win_row_q;
  logic        [     WordW-1:0]                               win_word_q;
  logic        [APB_DATA_W-1:0]                               win_wdata_q;
  logic                                                       win_en;
  logic                                                       win_write;
  logic                                                       win_blocked;
  row_t                                                       win_merged;
  logic                                                       win_ack_q;
  logic                                                       win_err_q;
  logic        [APB_DATA_W-1:0]                               win_rdata_q;
  logic                                                       unused_inputs;

  assign block_last = timebase_i.cycle ==
      ((timebase_i.rate == RATE_5G) ? CYCLE_W'(BLOCK_LEN - 1) : CYCLE_W'(2 * BLOCK_LEN - 1));

  // REQUESTS

  // A capture and an abort in one cycle start nothing, so the old snapshot stays.
  assign engine_busy = cap_busy || ver_busy || ver_pass || load_busy;
  assign capture_go = capture_i && !abort_i && !engine_busy;
  assign restore_go = restore_i && !abort_i && !engine_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      mse_ref_q <= '0;
    end else begin
      // A set belongs to the training it was captured in. Every training starts with a pipeline
      // restart (LISTEN or AGC entry), and a new training trains another channel and exports
      // new DFE taps to the partner's precoder, so the old set is invalid from then on.
      if (ctl_i.pipe_restart || capture_go || (abort_i && cap_busy)) begin
        valid_q <= 1'b0;
      end else if (cap_done) begin
        valid_q <= cap_success;
      end else if (win_write && (win_row_q == HEADER_ROW) &&
                   (win_word_q == WordW'(HDR_MARK_LSB / APB_DATA_W))) begin
        valid_q <= win_wdata_q[HDR_MARK_LSB%APB_DATA_W+:16] == VALID_MARK;
      end

      if (capture_go) begin
        mse_ref_q <= mse_lt_i;
      end else if (load_done && !abort_i) begin
        mse_ref_q <= ver_mse;
      end
    end
  end

  // CAPTURE, VERIFY AND LOAD

  abt_snap_capture u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .epoch_i     (timebase_i.epoch),
      .block_last_i(block_last),
      .start_i     (capture_go),
      .quiet_i     (ctl_i.con_hold),
      .abort_i     (abort_i),
      .rate_i      (ctl_i.rate),
      .role_i      (ctl_i.role),
      .echo_parts_i(ctl_i.echo_parts),
      .cap_i       (cap_i),
      .ffe_taps_i  (ffe_taps_i),
      .freq_i      (freq_i),
      .agc_gain_i  (agc_gain_i),
      .dc_offset_i (dc_offset_i),
      .mse_lt_i    (mse_lt_i),
      .busy_o      (cap_busy),
      .crc_owner_o (cap_crc_owner),
      .done_o      (cap_done),
      .swept_o     (swept_o),
      .success_o   (cap_success),
      .mse_ref_o   (cap_mse_ref),
      .job_o       (cap_job),
      .ram_we_o    (cap_we),
      .ram_addr_o  (cap_addr),
      .ram_wdata_o (cap_wdata),
      .crc_seed_o  (cap_crc_seed),
      .crc_row_o   (cap_crc_row),
      .crc_i       (crc_result)
  );

  abt_snap_verify u_verify (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (restore_go),
      .abort_i     (abort_i),
      .rate_i      (ctl_i.rate),
      .role_i      (ctl_i.role),
      .echo_parts_i(ctl_i.echo_parts),
      .busy_o      (ver_busy),
      .pass_o      (ver_pass),
      .refuse_o    (ver_refuse),
      .ram_en_o    (ver_en),
      .ram_addr_o  (ver_addr),
      .ram_rdata_i (ram_rdata),
      .crc_seed_o  (ver_crc_seed),
      .crc_row_o   (ver_crc_row),
      .crc_i       (crc_result),
      .ffe_taps_o  (ver_ffe),
      .agc_gain_o  (ver_agc),
      .dc_offset_o (ver_dc),
      .mse_o       (ver_mse),
      .freq_o      (ver_freq)
  );

  abt_snap_load u_load (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timebase_i  (timebase_i),
      .block_last_i(block_last),
      .start_i     (ver_pass),
      .abort_i     (abort_i),
      .rate_i      (ctl_i.rate),
      .echo_parts_i(ctl_i.echo_parts),
      .busy_o      (load_busy),
      .done_o      (load_done),
      .job_o       (load_job),
      .ram_en_o    (load_en),
      .ram_addr_o  (load_addr),
      .ram_rdata_i (ram_rdata),
      .res_o       (res_o)
  );

  // One CRC serves the capture and the verify pass, which never overlap.
  assign crc_seed = cap_crc_owner ? cap_crc_seed : ver_crc_seed;
  assign crc_row  = cap_crc_owner ? cap_crc_row : ver_crc_row;

  abt_snap_crc u_crc (
      .crc_i(crc_seed),
      .row_i(crc_row),
      .crc_o(crc_result)
  );

  // RECORD RAM

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = win_merged;
    if (cap_we) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = cap_addr;
      ram_wdata = cap_wdata;
    end else if (ver_en) begin
      ram_en   = 1'b1;
      ram_addr = ver_addr;
    end else if (load_en) begin
      ram_en   = 1'b1;
      ram_addr = load_addr;
    end else if (win_en) begin
      ram_en   = 1'b1;
      ram_we   = win_write;
      ram_addr = win_accept ? win_addr_i[SNAP_ADDR_W-1-:ROW_ADDR_W] : win_row_q;
    end
  end

  abt_ram_1p #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // APB WINDOW

  // Word w of row r is at window address 8r + w. Words 0 to 5 hold row bits 32w
  // upwards, word 6 holds bits 203:192, and word 7 reads zero. A write reads the
  // row and writes it back merged, because the macro has no write mask.
  assign win_accept = (win_state_q == WinIdle) && win_req_i && win_req_low_q;

  always_comb begin
    win_merged = ram_rdata;
    for (int word = 0; word < RowWords; word++) begin
      if (win_word_q == WordW'(word)) begin
        for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
          if (word * APB_DATA_W + bit_index < ROW_W) begin
            win_merged[word*APB_DATA_W+bit_index] = win_wdata_q[bit_index];
          end
        end
      end
    end
  end

  assign win_blocked = engine_busy || capture_go || restore_go;
  assign win_en = !win_blocked &&
      ((win_accept && (win_addr_i[WordW-1:0] != WordW'(RowWords))) ||
       ((win_state_q == WinAccess) && win_we_q));
  assign win_write = win_en && (win_state_q == WinAccess);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q   <= WinIdle;
      win_req_low_q <= 1'b0;
      win_we_q      <= 1'b0;
      win_row_q     <= '0;
      win_word_q    <= '0;
      win_wdata_q   <= '0;
      win_ack_q     <= 1'b0;
      win_err_q     <= 1'b0;
      win_rdata_q   <= '0;
    end else begin
      win_ack_q <= 1'b0;
      win_err_q <= 1'b0;

      if (!win_req_i) begin
        win_req_low_q <= 1'b1;
      end

      unique case (win_state_q)
        WinIdle: begin
          if (win_accept) begin
            win_req_low_q <= 1'b0;
            win_we_q      <= win_we_i;
            win_row_q     <= win_addr_i[SNAP_ADDR_W-1-:ROW_ADDR_W];
            win_word_q    <= win_addr_i[WordW-1:0];
            win_wdata_q   <= win_wdata_i;
            win_rdata_q   <= '0;
            if (win_blocked) begin
              win_ack_q <= 1'b1;
              win_err_q <= 1'b1;
            end else if (win_addr_i[WordW-1:0] == WordW'(RowWords)) begin
              win_ack_q <= 1'b1;
            end else begin
              win_state_q <= WinAccess;
            end
          end
        end

        default: begin
          win_state_q <= WinIdle;
          win_ack_q   <= 1'b1;
          if (win_blocked) begin
            win_err_q <= 1'b1;
          end else if (!win_we_q) begin
            win_rdata_q <= APB_DATA_W'(ram_rdata >> (int'(win_word_q) * APB_DATA_W));
          end
        end
      endcase
    end
  end

  // OUTPUTS

  assign busy_o            = engine_busy;
  assign valid_o           = valid_q;
  assign done_o            = cap_done;
  assign pass_o            = load_done;
  assign refuse_o          = ver_refuse;
  assign mse_ref_o         = mse_ref_q;
  assign job_o             = cap_job | load_job;
  assign ffe_load_o        = load_done;
  assign ffe_load_taps_o   = ver_ffe;
  assign freq_load_o       = load_done;
  assign freq_load_value_o = ver_freq;
  assign conv_load_o       = load_done;
  assign agc_load_gain_o   = ver_agc;
  assign dc_load_o         = ver_dc;
  assign win_ack_o         = win_ack_q;
  assign win_err_o         = win_err_q;
  assign win_rdata_o       = win_rdata_q;

  // Fields read by other units only
  assign unused_inputs     = ^{cfg_i, ctl_i, timebase_i.sym_en, timebase_i.blk_start, cap_mse_ref};

  // ASSERTIONS

  `ABT_ASSERT_ONEHOT0(one_ram_user, {cap_we, ver_en, load_en, win_en})
  `ABT_ASSERT_ONEHOT0(one_engine, {cap_busy, ver_busy || ver_pass, load_busy})
  `ABT_ASSERT_IMPLY(crc_owner_covers_capture, cap_busy, cap_crc_owner)
  `ABT_ASSERT_IMPLY(crc_free_for_verify, ver_busy, !cap_crc_owner)
  `ABT_ASSERT_IMPLY(no_request_while_busy, engine_busy, !capture_i && !restore_i)
  `ABT_ASSERT(one_request_at_a_time, !(capture_i && restore_i))
  // The first capture job must reach the sweep that starts in the boundary block, and the
  // second stream's join is counted from it.
  `ABT_ASSERT_IMPLY(capture_at_block_start, capture_i && !abort_i, timebase_i.cycle <= CYCLE_W'(1))
  `ABT_ASSERT_ONEHOT0(one_job, {cap_job.capture, load_job.restore})
  `ABT_ASSERT_NEXT(window_ack_once, win_ack_q, !win_ack_q)
  `ABT_ASSERT_IMPLY(window_idle_when_busy, engine_busy, !win_en)
  `ABT_ASSERT_KNOWN(verdict_known, {pass_o, refuse_o, done_o, valid_o})

endmodule

// Formal harness of the snapshot store with free requests, window and capture streams.
module abt_snap_fv
  import abt_pkg::*;
(
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input rate_e                                                       rate_i,
    input role_e                                                       role_i,
    input logic        [            3:0]                               echo_parts_i,
    input logic        [    EPOCH_W-1:0]                               epoch_i,
    input logic                                                        capture_i,
    input logic                                                        restore_i,
    input logic                                                        abort_i,
    input logic                                                        win_req_i,
    input logic                                                        win_we_i,
    input logic        [SNAP_ADDR_W-1:0]                               win_addr_i,
    input logic        [ APB_DATA_W-1:0]                               win_wdata_i,
    input xf_stream_t                                                  cap_i,
    input logic        [  NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_i,
    input logic signed [     FREQ_W-1:0]                               freq_i,
    input logic        [  NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_gain_i,
    input logic        [  NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_i,
    input logic        [  NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_lt_i
);

  // TIME BASE
  // A registered block counter at one rate, as the sequencer issues it.
  timebase_t               timebase;
  ctl_t                    ctl;
  logic      [CYCLE_W-1:0] cycle_q;
  logic      [EPOCH_W-1:0] epoch_q;
  rate_e                   tb_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q   <= '0;
      epoch_q   <= epoch_i;
      tb_rate_q <= rate_i;
    end else if (timebase.cycle == ((tb_rate_q == RATE_5G) ? CYCLE_W'(BLOCK_LEN - 1)
                                                           : CYCLE_W'(2 * BLOCK_LEN - 1))) begin
      cycle_q <= '0;
      epoch_q <= epoch_q + 1'b1;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_comb begin
    timebase           = '0;
    timebase.cycle     = cycle_q;
    timebase.epoch     = epoch_q;
    timebase.rate      = tb_rate_q;
    timebase.blk_start = cycle_q == '0;
    timebase.sym_en    = (tb_rate_q == RATE_5G) || !cycle_q[0];
    ctl                = '0;
    ctl.rate           = rate_i;
    ctl.role           = role_i;
    ctl.echo_parts     = echo_parts_i;
  end

  logic busy;
  logic restore_request;

  // Verify and load only read the RAM, and their ownership has its own proof, so the
  // capture proofs start no restore.
`ifdef SNAP_FV_CAPTURE
  assign restore_request = 1'b0;
`else
  assign restore_request = restore_i;
`endif

  abt_snap u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timebase_i       (timebase),
      .ctl_i            (ctl),
      .cfg_i            ('0),
      .capture_i        (capture_i),
      .restore_i        (restore_request),
      .abort_i          (abort_i),
      .busy_o           (busy),
      .valid_o          (),
      .done_o           (),
      .pass_o           (),
      .refuse_o         (),
      .mse_ref_o        (),
      .win_req_i        (win_req_i),
      .win_we_i         (win_we_i),
      .win_addr_i       (win_addr_i),
      .win_wdata_i      (win_wdata_i),
      .win_ack_o        (),
      .win_rdata_o      (),
      .win_err_o        (),
      .job_o            (),
      .cap_i            (cap_i),
      .res_o            (),
      .ffe_taps_i       (ffe_taps_i),
      .freq_i           (freq_i),
      .agc_gain_i       (agc_gain_i),
      .dc_offset_i      (dc_offset_i),
      .mse_lt_i         (mse_lt_i),
      .ffe_load_o       (),
      .ffe_load_taps_o  (),
      .freq_load_o      (),
      .freq_load_value_o(),
      .conv_load_o      (),
      .agc_load_gain_o  (),
      .dc_load_o        ()
  );

  // Live state of the previous cycle, held by the frozen loops during a capture
  logic        [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_q;
  logic signed [   FREQ_W-1:0]                               freq_q;
  logic        [NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_gain_q;
  logic        [NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_q;

  always_ff @(posedge clk_i) begin
    ffe_taps_q  <= ffe_taps_i;
    freq_q      <= freq_i;
    agc_gain_q  <= agc_gain_i;
    dc_offset_q <= dc_offset_i;
  end

  // ENVIRONMENT
  // The trace starts in reset, the programmed partition count is 1 to 8, no cycle
  // carries both a capture and a restore request, and the rate of the time base only
  // changes in reset.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (echo_parts_i >= 4'd1 && echo_parts_i <= 4'd8);
    // The sequencer raises at most one request to the store in a cycle, and asserts it.
    assume (!(capture_i && restore_i));
`ifdef SNAP_FV_CAPTURE_CRC
    // Every loop is frozen while the capture runs.
    if (busy) begin
      assume (ffe_taps_i == ffe_taps_q && freq_i == freq_q && agc_gain_i == agc_gain_q &&
              dc_offset_i == dc_offset_q);
    end
`endif
`ifdef SNAP_FV_NO_CAPTURE
    // Ownership has a proof of its own, so this one starts no capture.
    assume (!capture_i);
`endif
  end

endmodule

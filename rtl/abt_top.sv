// Four-pair 2.5G/5GBASE-T DSP with spectral echo and NEXT cancellation.
module abt_top
  import abt_pkg::*;
  import abt_xform_pkg::out_stream_t;
(
  // CLOCKS AND RESETS
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               pclk_i,
  input  logic                               presetn_i,

  // APB4
  input  logic [APB_ADDR_W-1:0]              paddr_i,
  input  logic                               psel_i,
  input  logic                               penable_i,
  input  logic                               pwrite_i,
  input  logic [APB_DATA_W-1:0]              pwdata_i,
  input  logic [APB_DATA_W/8-1:0]            pstrb_i,
  input  logic [2:0]                         pprot_i,
  output logic [APB_DATA_W-1:0]              prdata_o,
  output logic                               pready_o,
  output logic                               pslverr_o,
  output logic                               irq_o,

  // CONVERTERS
  input  logic [NUM_PAIRS-1:0][ADC_W-1:0]    adc_data_i,
  output logic [NUM_PAIRS-1:0][DAC_W-1:0]    dac_data_o,
  output logic                               conv_strobe_o,
  output logic [PHASE_W-1:0]                 phase_code_o,

  // PCS TRANSMIT
  input  logic [NUM_PAIRS-1:0][PAM_W-1:0]    pcs_tx_level_i,
  input  logic                               pcs_tx_precode_i,
  output logic                               pcs_tx_strobe_o,

  // PCS RECEIVE
  output logic [NUM_PAIRS-1:0][SOFT_W-1:0]   pcs_rx_soft_o,
  output logic [NUM_PAIRS-1:0][PAM_W-1:0]    pcs_rx_code_o,
  output logic                               pcs_rx_strobe_o,
  output logic                               pcs_rx_valid_o,
  input  logic                               pcs_rx_precode_i,
  input  logic                               pcs_retrain_i,
  output seq_state_e                         link_state_o
);

  // CONTROL AND CONFIGURATION
  timebase_t                          timebase;
  ctl_t                               ctl;
  logic                               agc_average;
  cfg_t                               cfg;
  cmd_t                               cmd;
  status_t                            status;
  logic [NUM_IRQ-1:0]                 irq_event;
  logic [NUM_IRQ-1:0]                 seq_irq_event;
  logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] thp_shadow;

  // TRANSMIT PATH
  logic [NUM_PAIRS-1:0][DAC_W-1:0]    tx_v;
  logic                               tx_v_valid;
  logic                               thp_armed;
  logic                               thp_precoding;
  logic                               thp_swap;
  logic [EPOCH_W-1:0]                 thp_swap_epoch;

  // RECEIVE PATH
  logic [NUM_PAIRS-1:0][RX_W-1:0]     rx_sample;
  logic                               rx_sample_valid;
  logic [NUM_PAIRS-1:0]               clip;
  logic [NUM_PAIRS-1:0][R_W-1:0]      cancelled;
  logic                               cancelled_valid;
  logic [NUM_PAIRS-1:0][EQ_IN_W-1:0]  eq_sample;
  logic                               eq_sample_valid;
  logic [NUM_PAIRS-1:0][ERR_W-1:0]    slicer_err;
  logic                               slicer_err_valid;
  logic [NUM_PAIRS-1:0][ERR_W-1:0]    err_sample;
  logic                               err_sample_valid;
  logic                               err_sample_first;
  logic [TAG_EPOCH_W-1:0]             err_sample_epoch;
  logic [NUM_PAIRS-1:0][SOFT_W-1:0]   eq_soft;
  logic [NUM_PAIRS-1:0][PAM_W-1:0]    eq_code;
  logic                               eq_sym_valid;
  logic [NUM_PAIRS-1:0]               modulo_active;
  logic [NUM_PAIRS-1:0][MSE_W-1:0]    mse;
  logic [NUM_PAIRS-1:0][MSE_W-1:0]    mse_lt;
  logic [NUM_PAIRS-1:0][MSE_W-1:0]    mse_block;
  logic                               eq_start_done;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps;
  logic signed [SOFT_W+2:0]           ted_sample;
  logic signed [PAM_W+1:0]            ted_decision;
  logic                               ted_valid;
  logic signed [FREQ_W-1:0]           tim_freq;
  logic                               freq_lock;

  // SPECTRAL CANCELLER
  xf_stream_t [NUM_PAIRS-1:0]         tx_spec;
  out_stream_t [NUM_PAIRS-1:0]        out_spec;
  xf_stream_t [NUM_PAIRS-1:0]         echo_est;
  xf_stream_t [NUM_PAIRS-1:0]         err_spec;
  xf_stream_t                         con_to_xf;
  xf_stream_t                         con_from_xf;
  xf_stream_t                         cap_to_xf;
  xf_stream_t                         cap_fft_to_xf;
  xf_stream_t                         cap_from_xf;
  xf_stream_t [NUM_RES_STREAMS-1:0]   res_to_xf;
  xf_stream_t [NUM_RES_STREAMS-1:0]   res_from_xf;
  abt_canc_pkg::sweep_t               sweep;
  coef_word_t                         coef_rd;
  fdl_word_t                          fdl_rd;
  fdl_exp_t                           fdl_exp;
  logic                               coef_wr_valid;
  logic [SLOT_W-1:0]                  coef_wr_slot;
  coef_word_t                         coef_wr;
  xf_stream_t                         ffe_to_xf;

  // SNAPSHOT
  snap_job_t                          snap_job;
  logic                               snap_capture;
  logic                               snap_restore;
  logic                               snap_abort;
  logic                               snap_busy;
  logic                               snap_valid;
  logic                               snap_done;
  logic                               snap_swept;
  logic                               snap_pass;
  logic                               snap_refuse;
  logic [NUM_PAIRS-1:0][MSE_W-1:0]    snap_mse_ref;
  logic                               snap_win_req;
  logic                               snap_win_we;
  logic [SNAP_ADDR_W-1:0]             snap_win_addr;
  logic [APB_DATA_W-1:0]              snap_win_wdata;
  logic                               snap_win_ack;
  logic [APB_DATA_W-1:0]              snap_win_rdata;
  logic                               snap_win_err;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps;
  logic                               ffe_load;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_load_taps;
  logic                               freq_load;
  logic signed [FREQ_W-1:0]           freq_load_value;
  logic [NUM_PAIRS-1:0][AGC_W-1:0]    agc_gain;
  logic [NUM_PAIRS-1:0][DC_W-1:0]     dc_offset;
  logic [NUM_PAIRS-1:0][R_W-1:0]      dc_fine;
  logic [NUM_PAIRS-1:0][DC_W-1:0]     dc_removed;
  logic                               conv_load;
  logic [NUM_PAIRS-1:0][AGC_W-1:0]    agc_load_gain;
  logic [NUM_PAIRS-1:0][DC_W-1:0]     dc_load_value;

  // CLK_I RESET
  // Every unit of the clk_i domain takes rst_ni through this synchronizer, so the domain leaves
  // reset on one clk_i edge wherever in the period the pin is released.
  logic                               rst_n;  // rst_ni, released on clk_i

  abt_rst_sync u_rst_sync (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_no          (rst_n)
  );

  // PCS RETRAIN REQUEST
  // The sequencer takes command pulses in the cycle they arrive, so the pin is registered here.
  logic                               pcs_retrain_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pcs_retrain_q <= 1'b0;
    end else begin
      pcs_retrain_q <= pcs_retrain_i;
    end
  end

  // REGISTERS
  abt_regs u_regs (
    .pclk_i          (pclk_i),
    .presetn_i       (presetn_i),
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .paddr_i         (paddr_i),
    .psel_i          (psel_i),
    .penable_i       (penable_i),
    .pwrite_i        (pwrite_i),
    .pwdata_i        (pwdata_i),
    .pstrb_i         (pstrb_i),
    .pprot_i         (pprot_i),
    .prdata_o        (prdata_o),
    .pready_o        (pready_o),
    .pslverr_o       (pslverr_o),
    .irq_o           (irq_o),
    .cfg_o           (cfg),
    .cmd_o           (cmd),
    .thp_shadow_o    (thp_shadow),
    .status_i        (status),
    .irq_event_i     (irq_event),
    .mse_i           (mse),
    .mse_lt_i        (mse_lt),
    .dfe_taps_i      (dfe_taps),
    .dc_offset_i     (dc_offset),
    .snap_req_o      (snap_win_req),
    .snap_we_o       (snap_win_we),
    .snap_addr_o     (snap_win_addr),
    .snap_wdata_o    (snap_win_wdata),
    .snap_ack_i      (snap_win_ack),
    .snap_rdata_i    (snap_win_rdata),
    .snap_err_i      (snap_win_err)
  );

  // SEQUENCER AND TIME BASE
  abt_seq u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .cmd_i           (cmd),
    .clip_i          (clip),
    .mse_i           (mse),
    .mse_lt_i        (mse_lt),
    .mse_block_i     (mse_block),
    .eq_start_done_i (eq_start_done),
    .freq_lock_i     (freq_lock),
    .thp_armed_i     (thp_armed),
    .thp_precoding_i (thp_precoding),
    .pcs_rx_precode_i(pcs_rx_precode_i),
    .pcs_rx_strobe_i (pcs_rx_strobe_o),
    .pcs_retrain_i   (pcs_retrain_q),
    .snap_busy_i     (snap_busy),
    .snap_valid_i    (snap_valid),
    .snap_done_i     (snap_done),
    .snap_swept_i    (snap_swept),
    .snap_pass_i     (snap_pass),
    .snap_refuse_i   (snap_refuse),
    .snap_mse_ref_i  (snap_mse_ref),
    .snap_capture_o  (snap_capture),
    .snap_restore_o  (snap_restore),
    .snap_abort_o    (snap_abort),
    .timebase_o      (timebase),
    .ctl_o           (ctl),
    .agc_average_o   (agc_average),
    .irq_event_o     (seq_irq_event),
    .link_state_o    (link_state_o)
  );

  // CONVERTER INTERFACE
  abt_conv u_conv (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .agc_average_i   (agc_average),
    .cfg_i           (cfg),
    .adc_data_i      (adc_data_i),
    .rx_o            (rx_sample),
    .rx_valid_o      (rx_sample_valid),
    .clip_o          (clip),
    .r_i             (cancelled),
    .r_valid_i       (cancelled_valid),
    .eq_o            (eq_sample),
    .eq_valid_o      (eq_sample_valid),
    .tx_v_i          (tx_v),
    .tx_valid_i      (tx_v_valid),
    .dac_data_o      (dac_data_o),
    .conv_strobe_o   (conv_strobe_o),
    .agc_gain_o      (agc_gain),
    .dc_offset_o     (dc_offset),
    .dc_fine_o       (dc_fine),
    .dc_removed_o    (dc_removed),
    .load_i          (conv_load),
    .load_agc_gain_i (agc_load_gain),
    .load_dc_i       (dc_load_value)
  );

  // PRECODER
  abt_thp u_thp (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .level_i         (pcs_tx_level_i),
    .precode_i       (pcs_tx_precode_i),
    .shadow_i        (thp_shadow),
    .commit_i        (cmd.thp_commit),
    .v_o             (tx_v),
    .v_valid_o       (tx_v_valid),
    .armed_o         (thp_armed),
    .precoding_o     (thp_precoding),
    .swap_o          (thp_swap),
    .swap_epoch_o    (thp_swap_epoch)
  );

  // TRANSFORM UNIT
  abt_xform u_xform (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .snap_job_i      (snap_job),
    .tx_i            (tx_v),
    .tx_valid_i      (tx_v_valid),
    .err_i           (err_sample),
    .err_valid_i     (err_sample_valid),
    .err_first_i     (err_sample_first),
    .err_epoch_i     (err_sample_epoch),
    .out_spec_i      (out_spec),
    .con_i           (con_to_xf),
    .cap_i           (cap_to_xf),
    .cap_fft_i       (cap_fft_to_xf),
    .ffe_i           (ffe_to_xf),
    .res_i           (res_to_xf),
    .tx_spec_o       (tx_spec),
    .echo_est_o      (echo_est),
    .err_spec_o      (err_spec),
    .con_o           (con_from_xf),
    .cap_o           (cap_from_xf),
    .res_o           (res_from_xf)
  );

  // FILTER BANK
  abt_fbank u_fbank (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .tx_spec_i       (tx_spec),
    .out_spec_o      (out_spec),
    .sweep_o         (sweep),
    .coef_rd_o       (coef_rd),
    .fdl_rd_o        (fdl_rd),
    .fdl_exp_o       (fdl_exp),
    .coef_wr_valid_i (coef_wr_valid),
    .coef_wr_slot_i  (coef_wr_slot),
    .coef_wr_i       (coef_wr)
  );

  // COEFFICIENT UPDATE
  abt_update u_update (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .snap_job_i      (snap_job),
    .tx_spec_i       (tx_spec),
    .err_spec_i      (err_spec),
    .sweep_i         (sweep),
    .coef_rd_i       (coef_rd),
    .fdl_rd_i        (fdl_rd),
    .fdl_exp_i       (fdl_exp),
    .coef_wr_valid_o (coef_wr_valid),
    .coef_wr_slot_o  (coef_wr_slot),
    .coef_wr_o       (coef_wr),
    .con_o           (con_to_xf),
    .con_i           (con_from_xf),
    .cap_o           (cap_to_xf),
    .cap_fft_o       (cap_fft_to_xf),
    .res_i           (res_from_xf),
    .ffe_taps_i      (ffe_taps),
    .ffe_o           (ffe_to_xf)
  );

  // CANCELLER SUM
  abt_ecsum u_ecsum (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .rx_i            (rx_sample),
    .rx_valid_i      (rx_sample_valid),
    .echo_est_i      (echo_est),
    .dc_fine_i       (dc_fine),
    .r_o             (cancelled),
    .r_valid_o       (cancelled_valid),
    .slicer_err_i    (slicer_err),
    .slicer_err_valid_i (slicer_err_valid),
    .err_o           (err_sample),
    .err_valid_o     (err_sample_valid),
    .err_first_o     (err_sample_first),
    .err_epoch_o     (err_sample_epoch)
  );

  // RECEIVE EQUALIZER
  abt_rxeq u_rxeq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .cfg_i           (cfg),
    .eq_i            (eq_sample),
    .eq_valid_i      (eq_sample_valid),
    .rx_precode_i    (pcs_rx_precode_i),
    .rx_strobe_i     (pcs_rx_strobe_o),
    .soft_o          (eq_soft),
    .code_o          (eq_code),
    .sym_valid_o     (eq_sym_valid),
    .slicer_err_o    (slicer_err),
    .slicer_err_valid_o (slicer_err_valid),
    .ted_sample_o    (ted_sample),
    .ted_decision_o  (ted_decision),
    .ted_valid_o     (ted_valid),
    .modulo_active_o (modulo_active),
    .mse_o           (mse),
    .mse_lt_o        (mse_lt),
    .mse_block_o     (mse_block),
    .dfe_taps_o      (dfe_taps),
    .ffe_taps_o      (ffe_taps),
    .ffe_load_i      (ffe_load),
    .ffe_load_taps_i (ffe_load_taps),
    .start_done_o    (eq_start_done)
  );

  // TIMING RECOVERY
  abt_timing u_timing (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .cfg_i           (cfg),
    .ted_sample_i    (ted_sample),
    .ted_decision_i  (ted_decision),
    .ted_valid_i     (ted_valid),
    .ted_train_i     (!modulo_active[0]),
    .phase_code_o    (phase_code_o),
    .freq_o          (tim_freq),
    .lock_o          (freq_lock),
    .freq_load_i     (freq_load),
    .freq_load_value_i (freq_load_value)
  );

  // DESKEW
  abt_deskew u_deskew (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .cfg_i           (cfg),
    .soft_i          (eq_soft),
    .code_i          (eq_code),
    .valid_i         (eq_sym_valid),
    .soft_o          (pcs_rx_soft_o),
    .code_o          (pcs_rx_code_o),
    .strobe_o        (pcs_rx_strobe_o),
    .data_valid_o    (pcs_rx_valid_o)
  );

  // SNAPSHOT STORE
  abt_snap u_snap (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .timebase_i      (timebase),
    .ctl_i           (ctl),
    .cfg_i           (cfg),
    .capture_i       (snap_capture),
    .restore_i       (snap_restore),
    .abort_i         (snap_abort),
    .busy_o          (snap_busy),
    .valid_o         (snap_valid),
    .done_o          (snap_done),
    .swept_o         (snap_swept),
    .pass_o          (snap_pass),
    .refuse_o        (snap_refuse),
    .mse_ref_o       (snap_mse_ref),
    .win_req_i       (snap_win_req),
    .win_we_i        (snap_win_we),
    .win_addr_i      (snap_win_addr),
    .win_wdata_i     (snap_win_wdata),
    .win_ack_o       (snap_win_ack),
    .win_rdata_o     (snap_win_rdata),
    .win_err_o       (snap_win_err),
    .job_o           (snap_job),
    .cap_i           (cap_from_xf),
    .res_o           (res_to_xf),
    .ffe_taps_i      (ffe_taps),
    .freq_i          (tim_freq),
    .agc_gain_i      (agc_gain),
    .dc_offset_i     (dc_removed),
    .mse_lt_i        (mse_lt),
    .ffe_load_o      (ffe_load),
    .ffe_load_taps_o (ffe_load_taps),
    .freq_load_o     (freq_load),
    .freq_load_value_o (freq_load_value),
    .conv_load_o     (conv_load),
    .agc_load_gain_o (agc_load_gain),
    .dc_load_o       (dc_load_value)
  );

  // STATUS AND INTERRUPTS
  always_comb begin
    irq_event                    = seq_irq_event;
    irq_event[IRQ_THP_SWAP]      = seq_irq_event[IRQ_THP_SWAP] | thp_swap;
    irq_event[IRQ_CLIP]          = seq_irq_event[IRQ_CLIP] | (|clip);
    irq_event[IRQ_FREQ_LOCK]     = seq_irq_event[IRQ_FREQ_LOCK];
  end

  always_comb begin
    status                = '0;
    status.state          = ctl.state;
    status.epoch          = timebase.epoch;
    status.rate           = ctl.rate;
    status.role           = ctl.role;
    status.echo_parts     = ctl.echo_parts;
    status.link_up        = pcs_rx_valid_o;
    status.snap_valid     = snap_valid;
    status.snap_busy      = snap_busy;
    status.thp_armed      = thp_armed;
    status.thp_precoding  = thp_precoding;
    status.thp_swap_epoch = thp_swap_epoch;
    status.freq_lock      = freq_lock;
    status.freq           = tim_freq;
    status.phase          = phase_code_o;
    status.freeze         = ctl.freeze;
    status.modulo_active  = modulo_active;
    status.agc_gain       = agc_gain;
  end

  assign pcs_tx_strobe_o = timebase.sym_en;

endmodule

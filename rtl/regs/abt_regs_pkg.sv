// Register map of the APB4 slave: addresses, field positions and reset values.
package abt_regs_pkg;

  // Every constant here has a twin in the C register header, and a test compares the two:
  // X_LSB pairs with ABT_X_SHIFT, X_WIDTH with ABT_X_MASK and any other X with ABT_X.
  // Keep every value a plain literal so that the test can read it.

  // IDENTIFICATION
  localparam logic [15:0] ID_ADDR = 16'h0000;
  localparam logic [31:0] ID_VALUE = 32'h4142_5445;  // "ABTE"
  localparam logic [15:0] VERSION_ADDR = 16'h0004;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // MODES
  localparam logic [15:0] MODE_ADDR = 16'h0010;
  localparam logic [31:0] MODE_RESET = 32'h0000_0800;
  localparam int unsigned MODE_RATE_LSB = 0;
  localparam int unsigned MODE_RATE_WIDTH = 1;
  localparam int unsigned MODE_ROLE_LSB = 1;
  localparam int unsigned MODE_ROLE_WIDTH = 1;
  localparam int unsigned MODE_LMS_ONLY_LSB = 2;
  localparam int unsigned MODE_LMS_ONLY_WIDTH = 1;
  localparam int unsigned MODE_ECHO_PARTS_LSB = 8;
  localparam int unsigned MODE_ECHO_PARTS_WIDTH = 4;
  localparam int unsigned MODE_RATE_5G = 0;
  localparam int unsigned MODE_RATE_2G5 = 1;
  localparam int unsigned MODE_ROLE_MASTER = 0;
  localparam int unsigned MODE_ROLE_SLAVE = 1;

  // COMMANDS
  localparam logic [15:0] CMD_ADDR = 16'h0014;
  localparam int unsigned CMD_START_LSB = 0;
  localparam int unsigned CMD_START_WIDTH = 1;
  localparam int unsigned CMD_PROCEED_LSB = 1;
  localparam int unsigned CMD_PROCEED_WIDTH = 1;
  localparam int unsigned CMD_STOP_LSB = 2;
  localparam int unsigned CMD_STOP_WIDTH = 1;
  localparam int unsigned CMD_RETRAIN_LSB = 3;
  localparam int unsigned CMD_RETRAIN_WIDTH = 1;
  localparam int unsigned CMD_CAPTURE_LSB = 4;
  localparam int unsigned CMD_CAPTURE_WIDTH = 1;
  localparam int unsigned CMD_THP_COMMIT_LSB = 5;
  localparam int unsigned CMD_THP_COMMIT_WIDTH = 1;

  // SNAPSHOT CAPTURE
  localparam logic [15:0] CAPTURE_ADDR = 16'h0018;
  localparam logic [31:0] CAPTURE_RESET = 32'h0001_1000;
  localparam int unsigned CAPTURE_PERIOD_LSB = 0;
  localparam int unsigned CAPTURE_PERIOD_WIDTH = 16;
  localparam int unsigned CAPTURE_AUTO_LSB = 16;
  localparam int unsigned CAPTURE_AUTO_WIDTH = 1;

  // TRAINING LIMITS
  localparam logic [15:0] LIMIT_ADDR = 16'h0020;
  localparam logic [31:0] LIMIT_RESET = 32'h0040_1000;
  localparam int unsigned LIMIT_BLOCKS_LSB = 0;
  localparam int unsigned LIMIT_BLOCKS_WIDTH = 16;
  localparam int unsigned LIMIT_AGC_BLOCKS_LSB = 16;
  localparam int unsigned LIMIT_AGC_BLOCKS_WIDTH = 8;

  // MSE THRESHOLDS AND MARGINS
  localparam logic [15:0] MSE_THRESH_ADDR = 16'h0024;
  localparam logic [31:0] MSE_THRESH_RESET = 32'hB100_0A00;
  localparam int unsigned MSE_THRESH_EQ_LSB = 0;
  localparam int unsigned MSE_THRESH_EQ_WIDTH = 16;
  localparam int unsigned MSE_THRESH_FLOOR_LSB = 16;  // top 12 bits of a u0.16 floor
  localparam int unsigned MSE_THRESH_FLOOR_WIDTH = 12;
  localparam int unsigned MSE_THRESH_RATIO_LSB = 28;
  localparam int unsigned MSE_THRESH_RATIO_WIDTH = 4;

  localparam logic [15:0] MSE_MARGIN_ADDR = 16'h0028;
  localparam logic [31:0] MSE_MARGIN_RESET = 32'h0280_0400;
  localparam int unsigned MSE_MARGIN_CAPTURE_LSB = 0;
  localparam int unsigned MSE_MARGIN_CAPTURE_WIDTH = 16;
  localparam int unsigned MSE_MARGIN_RESTORE_LSB = 16;
  localparam int unsigned MSE_MARGIN_RESTORE_WIDTH = 16;

  localparam logic [15:0] RESTORE_ADDR = 16'h002C;
  localparam logic [31:0] RESTORE_RESET = 32'h0000_0080;
  localparam int unsigned RESTORE_WINDOW_LSB = 0;
  localparam int unsigned RESTORE_WINDOW_WIDTH = 16;

  // FREEZE
  localparam logic [15:0] FREEZE_ADDR = 16'h0030;
  localparam logic [31:0] FREEZE_RESET = 32'h0100_0008;
  localparam int unsigned FREEZE_HOLD_LSB = 0;
  localparam int unsigned FREEZE_HOLD_WIDTH = 8;
  localparam int unsigned FREEZE_LIMIT_LSB = 16;
  localparam int unsigned FREEZE_LIMIT_WIDTH = 16;

  // AGC AND TIMING
  localparam logic [15:0] AGC_ADDR = 16'h0034;
  localparam logic [31:0] AGC_RESET = 32'h0000_0340;
  localparam int unsigned AGC_TARGET_LSB = 0;
  localparam int unsigned AGC_TARGET_WIDTH = 12;

  localparam logic [15:0] TIMING_ADDR = 16'h0038;
  localparam logic [31:0] TIMING_RESET = 32'h0400_6000;
  localparam int unsigned TIMING_PHASE_CODE_LSB = 0;
  localparam int unsigned TIMING_PHASE_CODE_WIDTH = 10;
  localparam int unsigned TIMING_TED_TARGET_LSB = 10;
  localparam int unsigned TIMING_TED_TARGET_WIDTH = 6;
  localparam int unsigned TIMING_LOCK_THRESHOLD_LSB = 16;
  localparam int unsigned TIMING_LOCK_THRESHOLD_WIDTH = 16;

  // RECEIVE POLARITY
  localparam logic [15:0] POLARITY_ADDR = 16'h001C;
  localparam logic [31:0] POLARITY_RESET = 32'h0000_0000;
  localparam int unsigned POLARITY_INVERT_LSB = 0;
  localparam int unsigned POLARITY_INVERT_WIDTH = 4;

  // DESKEW
  localparam logic [15:0] DESKEW_ADDR = 16'h003C;
  localparam logic [31:0] DESKEW_RESET = 32'h0000_0000;
  localparam int unsigned DESKEW_PAIR0_LSB = 0;
  localparam int unsigned DESKEW_PAIR0_WIDTH = 5;
  localparam int unsigned DESKEW_PAIR1_LSB = 8;
  localparam int unsigned DESKEW_PAIR1_WIDTH = 5;
  localparam int unsigned DESKEW_PAIR2_LSB = 16;
  localparam int unsigned DESKEW_PAIR2_WIDTH = 5;
  localparam int unsigned DESKEW_PAIR3_LSB = 24;
  localparam int unsigned DESKEW_PAIR3_WIDTH = 5;

  // GEAR SCHEDULES
  // One register per gear_e value, at GEAR_BASE_ADDR + 4 * gear.
  localparam logic [15:0] GEAR_BASE_ADDR = 16'h0040;
  localparam logic [15:0] GEAR_ECHO_ADDR = 16'h0040;
  localparam logic [15:0] GEAR_NEXT_ADDR = 16'h0044;
  localparam logic [15:0] GEAR_FFE_ADDR = 16'h0048;
  localparam logic [15:0] GEAR_DFE_ADDR = 16'h004C;
  localparam logic [15:0] GEAR_TKP_ADDR = 16'h0050;
  localparam logic [15:0] GEAR_TKI_ADDR = 16'h0054;
  localparam logic [15:0] GEAR_AGC_ADDR = 16'h0058;
  localparam int unsigned GEAR_SHIFT0_LSB = 0;
  localparam int unsigned GEAR_SHIFT0_WIDTH = 5;
  localparam int unsigned GEAR_SHIFT1_LSB = 5;
  localparam int unsigned GEAR_SHIFT1_WIDTH = 5;
  localparam int unsigned GEAR_SHIFT_TRACK_LSB = 10;
  localparam int unsigned GEAR_SHIFT_TRACK_WIDTH = 5;
  localparam int unsigned GEAR_DUR0_LSB = 16;
  localparam int unsigned GEAR_DUR0_WIDTH = 8;
  localparam int unsigned GEAR_DUR1_LSB = 24;
  localparam int unsigned GEAR_DUR1_WIDTH = 8;
  localparam logic [31:0] GEAR_ECHO_RESET = 32'h0818_48E6;
  localparam logic [31:0] GEAR_NEXT_RESET = 32'h2020_4906;
  localparam logic [31:0] GEAR_FFE_RESET = 32'h2814_398B;
  localparam logic [31:0] GEAR_DFE_RESET = 32'h2814_358B;
  localparam logic [31:0] GEAR_TKP_RESET = 32'h0810_316A;
  localparam logic [31:0] GEAR_TKI_RESET = 32'h0810_6B16;
  localparam logic [31:0] GEAR_AGC_RESET = 32'h0202_2906;

  // STATUS
  localparam logic [15:0] STATUS_ADDR = 16'h0080;
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_STATE_WIDTH = 4;
  localparam int unsigned STATUS_STATE_IDLE = 0;
  localparam int unsigned STATUS_STATE_LISTEN = 1;
  localparam int unsigned STATUS_STATE_AGC = 2;
  localparam int unsigned STATUS_STATE_ECHO = 3;
  localparam int unsigned STATUS_STATE_NEXT = 4;
  localparam int unsigned STATUS_STATE_SILENT = 5;
  localparam int unsigned STATUS_STATE_TIMING = 6;
  localparam int unsigned STATUS_STATE_EQ = 7;
  localparam int unsigned STATUS_STATE_EXCHANGE = 8;
  localparam int unsigned STATUS_STATE_DATA = 9;
  localparam int unsigned STATUS_STATE_RESTORE = 10;
  localparam int unsigned STATUS_RATE_LSB = 4;
  localparam int unsigned STATUS_RATE_WIDTH = 1;
  localparam int unsigned STATUS_ROLE_LSB = 5;
  localparam int unsigned STATUS_ROLE_WIDTH = 1;
  localparam int unsigned STATUS_ECHO_PARTS_LSB = 8;
  localparam int unsigned STATUS_ECHO_PARTS_WIDTH = 4;
  localparam int unsigned STATUS_LINK_UP_LSB = 12;
  localparam int unsigned STATUS_LINK_UP_WIDTH = 1;
  localparam int unsigned STATUS_SNAP_VALID_LSB = 13;
  localparam int unsigned STATUS_SNAP_VALID_WIDTH = 1;
  localparam int unsigned STATUS_SNAP_BUSY_LSB = 14;
  localparam int unsigned STATUS_SNAP_BUSY_WIDTH = 1;
  localparam int unsigned STATUS_THP_ARMED_LSB = 15;
  localparam int unsigned STATUS_THP_ARMED_WIDTH = 1;
  localparam int unsigned STATUS_THP_PRECODING_LSB = 16;
  localparam int unsigned STATUS_THP_PRECODING_WIDTH = 1;
  localparam int unsigned STATUS_FREQ_LOCK_LSB = 17;
  localparam int unsigned STATUS_FREQ_LOCK_WIDTH = 1;
  localparam int unsigned STATUS_FREEZE_LSB = 20;
  localparam int unsigned STATUS_FREEZE_WIDTH = 4;
  localparam int unsigned STATUS_MODULO_ACTIVE_LSB = 24;
  localparam int unsigned STATUS_MODULO_ACTIVE_WIDTH = 4;

  localparam logic [15:0] EPOCH_ADDR = 16'h0084;
  localparam int unsigned EPOCH_BLOCK_LSB = 0;
  localparam int unsigned EPOCH_BLOCK_WIDTH = 16;
  localparam int unsigned EPOCH_THP_SWAP_LSB = 16;
  localparam int unsigned EPOCH_THP_SWAP_WIDTH = 16;

  localparam logic [15:0] FREQ_ADDR = 16'h0088;
  localparam int unsigned FREQ_VALUE_LSB = 0;
  localparam int unsigned FREQ_VALUE_WIDTH = 20;

  localparam logic [15:0] PHASE_ADDR = 16'h008C;
  localparam int unsigned PHASE_CODE_LSB = 0;
  localparam int unsigned PHASE_CODE_WIDTH = 10;

  // INTERRUPTS
  // Bit positions follow irq_e and are the same in all three registers.
  localparam logic [15:0] IRQ_STATUS_ADDR = 16'h0090;
  localparam logic [15:0] IRQ_ENABLE_ADDR = 16'h0094;
  localparam logic [15:0] IRQ_RAW_ADDR = 16'h0098;
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_0000;
  localparam int unsigned IRQ_DATA_UP_LSB = 0;
  localparam int unsigned IRQ_DATA_UP_WIDTH = 1;
  localparam int unsigned IRQ_TIMEOUT_LSB = 1;
  localparam int unsigned IRQ_TIMEOUT_WIDTH = 1;
  localparam int unsigned IRQ_FALLBACK_LSB = 2;
  localparam int unsigned IRQ_FALLBACK_WIDTH = 1;
  localparam int unsigned IRQ_RESTORE_DONE_LSB = 3;
  localparam int unsigned IRQ_RESTORE_DONE_WIDTH = 1;
  localparam int unsigned IRQ_RESTORE_REFUSED_LSB = 4;
  localparam int unsigned IRQ_RESTORE_REFUSED_WIDTH = 1;
  localparam int unsigned IRQ_CAPTURE_DONE_LSB = 5;
  localparam int unsigned IRQ_CAPTURE_DONE_WIDTH = 1;
  localparam int unsigned IRQ_FREEZE_LIMIT_LSB = 6;
  localparam int unsigned IRQ_FREEZE_LIMIT_WIDTH = 1;
  localparam int unsigned IRQ_THP_SWAP_LSB = 7;
  localparam int unsigned IRQ_THP_SWAP_WIDTH = 1;
  localparam int unsigned IRQ_CLIP_LSB = 8;
  localparam int unsigned IRQ_CLIP_WIDTH = 1;
  localparam int unsigned IRQ_FREQ_LOCK_LSB = 9;
  localparam int unsigned IRQ_FREQ_LOCK_WIDTH = 1;
  localparam int unsigned IRQ_MSE_CHECK_FAIL_LSB = 10;
  localparam int unsigned IRQ_MSE_CHECK_FAIL_WIDTH = 1;

  // PER-PAIR MEASUREMENTS
  // Pair p occupies PAIR_BASE_ADDR + PAIR_STRIDE * p.
  localparam logic [15:0] PAIR_BASE_ADDR = 16'h00C0;
  localparam logic [15:0] PAIR_STRIDE = 16'h0010;
  localparam logic [15:0] PAIR_MSE_OFFSET = 16'h0000;
  localparam logic [15:0] PAIR_MSE_LT_OFFSET = 16'h0004;
  localparam logic [15:0] PAIR_DC_OFFSET = 16'h0008;
  localparam logic [15:0] PAIR_AGC_GAIN_OFFSET = 16'h000C;
  localparam int unsigned PAIR_MSE_LSB = 0;
  localparam int unsigned PAIR_MSE_WIDTH = 16;
  localparam int unsigned PAIR_DC_LSB = 0;
  localparam int unsigned PAIR_DC_WIDTH = 16;
  localparam int unsigned PAIR_AGC_GAIN_LSB = 0;
  localparam int unsigned PAIR_AGC_GAIN_WIDTH = 12;

  // TAP ARRAYS
  // Tap k of pair p sits at BASE + TAP_PAIR_STRIDE * p + 4 * k, one tap per word.
  localparam logic [15:0] THP_SHADOW_BASE_ADDR = 16'h0400;
  localparam logic [15:0] DFE_TAP_BASE_ADDR = 16'h0600;
  localparam logic [15:0] TAP_PAIR_STRIDE = 16'h0080;
  localparam int unsigned TAP_COEF_LSB = 0;
  localparam int unsigned TAP_COEF_WIDTH = 14;

  // SNAPSHOT WINDOW
  // Word w of the snapshot store sits at SNAP_BASE_ADDR + 4 * w.
  localparam logic [15:0] SNAP_BASE_ADDR = 16'h2000;
  localparam int unsigned SNAP_WORDS = 2048;

endpackage

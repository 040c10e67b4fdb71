// Register file, address decode and snapshot window port in the clk_i domain.
`include "abt_assert.svh"

module abt_regs_file
  import abt_pkg::*;
  import abt_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ACCESS FROM THE BRIDGE
    input  logic                    acc_valid_i,  // first cycle of an access
    input  logic [  APB_ADDR_W-1:0] acc_addr_i,
    input  logic                    acc_write_i,
    input  logic [  APB_DATA_W-1:0] acc_wdata_i,
    input  logic [APB_DATA_W/8-1:0] acc_strb_i,
    output logic                    acc_done_o,
    output logic [  APB_DATA_W-1:0] acc_rdata_o,
    output logic                    acc_err_o,

    // CONFIGURATION AND STATUS
    output cfg_t                                                  cfg_o,
    output cmd_t                                                  cmd_o,
    output logic    [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] thp_shadow_o,
    input  status_t                                               status_i,
    input  logic    [  NUM_IRQ-1:0]                               irq_event_i,
    input  logic    [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_i,
    input  logic    [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_lt_i,
    input  logic    [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps_i,
    input  logic    [NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_i,
    output logic                                                  irq_o,

    // SNAPSHOT WINDOW
    output logic                   snap_req_o,
    output logic                   snap_we_o,
    output logic [SNAP_ADDR_W-1:0] snap_addr_o,
    output logic [ APB_DATA_W-1:0] snap_wdata_o,
    input  logic                   snap_ack_i,
    input  logic [ APB_DATA_W-1:0] snap_rdata_i,
    input  logic                   snap_err_i
);

  localparam int unsigned DataWidth = APB_DATA_W;
  localparam int unsigned StrbWidth = APB_DATA_W / 8;
  localparam int unsigned TapWidth = $clog2(THP_TAPS);
  localparam int unsigned GearWidth = $clog2(NUM_GEARS);
  localparam int unsigned RegionLsb = 9;  // THP shadow and DFE regions are 512 bytes each
  localparam int unsigned PairBlockLsb = 6;  // four pairs of 16 bytes
  localparam int unsigned GearBlockLsb = 5;  // eight words, seven used
  localparam int unsigned FloorShift = MSE_W - MSE_THRESH_FLOOR_WIDTH;

  typedef logic [DataWidth-1:0] word_t;

  typedef enum logic [4:0] {
    TGT_NONE,
    TGT_ID,
    TGT_VERSION,
    TGT_MODE,
    TGT_CMD,
    TGT_CAPTURE,
    TGT_LIMIT,
    TGT_MSE_THRESH,
    TGT_MSE_MARGIN,
    TGT_RESTORE,
    TGT_FREEZE,
    TGT_AGC,
    TGT_TIMING,
    TGT_DESKEW,
    TGT_POLARITY,
    TGT_GEAR,
    TGT_STATUS,
    TGT_EPOCH,
    TGT_FREQ,
    TGT_PHASE,
    TGT_IRQ_STATUS,
    TGT_IRQ_ENABLE,
    TGT_IRQ_RAW,
    TGT_PAIR_MSE,
    TGT_PAIR_MSE_LT,
    TGT_PAIR_DC,
    TGT_PAIR_AGC_GAIN,
    TGT_THP_SHADOW,
    TGT_DFE_TAP,
    TGT_SNAP
  } target_e;

  // FIELD HELPERS
  function automatic word_t field_mask(int unsigned lsb, int unsigned width);
    return ((word_t'(1) << width) - word_t'(1)) << lsb;
  endfunction

  function automatic word_t put(word_t value, int unsigned lsb, int unsigned width);
    return (value << lsb) & field_mask(lsb, width);
  endfunction

  function automatic word_t get(word_t image, int unsigned lsb, int unsigned width);
    return (image & field_mask(lsb, width)) >> lsb;
  endfunction

  function automatic word_t byte_mask(logic [StrbWidth-1:0] strb);
    word_t mask;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  // REGISTER IMAGES
  // The RW registers are kept as cfg_t fields. These two functions map the fields of one
  // register to the word seen on APB and back.
  function automatic word_t rw_image(cfg_t cfg, target_e target, logic [GearWidth-1:0] gear);
    word_t image;
    unique case (target)
      TGT_MODE:
      image = put(word_t'(cfg.rate), MODE_RATE_LSB, MODE_RATE_WIDTH) |
          put(word_t'(cfg.role), MODE_ROLE_LSB, MODE_ROLE_WIDTH) |
          put(word_t'(cfg.lms_only), MODE_LMS_ONLY_LSB, MODE_LMS_ONLY_WIDTH) |
          put(word_t'(cfg.echo_parts), MODE_ECHO_PARTS_LSB, MODE_ECHO_PARTS_WIDTH);
      TGT_CAPTURE:
      image = put(word_t'(cfg.capture_period), CAPTURE_PERIOD_LSB, CAPTURE_PERIOD_WIDTH) |
          put(word_t'(cfg.capture_auto), CAPTURE_AUTO_LSB, CAPTURE_AUTO_WIDTH);
      TGT_LIMIT:
      image = put(word_t'(cfg.limit_blocks), LIMIT_BLOCKS_LSB, LIMIT_BLOCKS_WIDTH) |
          put(word_t'(cfg.agc_blocks), LIMIT_AGC_BLOCKS_LSB, LIMIT_AGC_BLOCKS_WIDTH);
      TGT_MSE_THRESH:
      image = put(
          word_t'(cfg.mse_eq_threshold), MSE_THRESH_EQ_LSB, MSE_THRESH_EQ_WIDTH
      ) | put(
          word_t'(cfg.mse_jump_floor[MSE_W-1:FloorShift]),
          MSE_THRESH_FLOOR_LSB,
          MSE_THRESH_FLOOR_WIDTH
      ) | put(
          word_t'(cfg.mse_jump_ratio), MSE_THRESH_RATIO_LSB, MSE_THRESH_RATIO_WIDTH
      );
      TGT_MSE_MARGIN:
      image = put(word_t'(cfg.capture_margin), MSE_MARGIN_CAPTURE_LSB, MSE_MARGIN_CAPTURE_WIDTH) |
          put(word_t'(cfg.restore_margin), MSE_MARGIN_RESTORE_LSB, MSE_MARGIN_RESTORE_WIDTH);
      TGT_RESTORE:
      image = put(word_t'(cfg.restore_window), RESTORE_WINDOW_LSB, RESTORE_WINDOW_WIDTH);
      TGT_FREEZE:
      image = put(word_t'(cfg.hold_blocks), FREEZE_HOLD_LSB, FREEZE_HOLD_WIDTH) |
          put(word_t'(cfg.freeze_limit), FREEZE_LIMIT_LSB, FREEZE_LIMIT_WIDTH);
      TGT_AGC: image = put(word_t'(cfg.agc_target), AGC_TARGET_LSB, AGC_TARGET_WIDTH);
      TGT_TIMING:
      image = put(word_t'(cfg.phase_code), TIMING_PHASE_CODE_LSB, TIMING_PHASE_CODE_WIDTH) |
          put(word_t'($unsigned(cfg.ted_target)), TIMING_TED_TARGET_LSB, TIMING_TED_TARGET_WIDTH) |
          put(word_t'(cfg.lock_threshold), TIMING_LOCK_THRESHOLD_LSB, TIMING_LOCK_THRESHOLD_WIDTH);
      TGT_DESKEW:
      image = put(word_t'(cfg.deskew_delay[0]), DESKEW_PAIR0_LSB, DESKEW_PAIR0_WIDTH) |
          put(word_t'(cfg.deskew_delay[1]), DESKEW_PAIR1_LSB, DESKEW_PAIR1_WIDTH) |
          put(word_t'(cfg.deskew_delay[2]), DESKEW_PAIR2_LSB, DESKEW_PAIR2_WIDTH) |
          put(word_t'(cfg.deskew_delay[3]), DESKEW_PAIR3_LSB, DESKEW_PAIR3_WIDTH);
      TGT_POLARITY: image = put(word_t'(cfg.rx_invert), POLARITY_INVERT_LSB, POLARITY_INVERT_WIDTH);
      TGT_GEAR: begin
        image = '0;
        for (int index = 0; index < NUM_GEARS; index++) begin
          if (gear == GearWidth'(index)) begin
            image = put(word_t'(cfg.gear[index].shift0), GEAR_SHIFT0_LSB, GEAR_SHIFT0_WIDTH) |
                put(word_t'(cfg.gear[index].shift1), GEAR_SHIFT1_LSB, GEAR_SHIFT1_WIDTH) | put(
                word_t'(cfg.gear[index].shift_track), GEAR_SHIFT_TRACK_LSB, GEAR_SHIFT_TRACK_WIDTH)
                | put(word_t'(cfg.gear[index].dur0), GEAR_DUR0_LSB, GEAR_DUR0_WIDTH) |
                put(word_t'(cfg.gear[index].dur1), GEAR_DUR1_LSB, GEAR_DUR1_WIDTH);
          end
        end
      end
      default: image = '0;
    endcase
    return image;
  endfunction

  function automatic cfg_t rw_apply(cfg_t cfg, target_e target, logic [GearWidth-1:0] gear,
                                    word_t image);
    unique case (target)
      TGT_MODE: begin
        cfg.rate       = rate_e'(get(image, MODE_RATE_LSB, MODE_RATE_WIDTH));
        cfg.role       = role_e'(get(image, MODE_ROLE_LSB, MODE_ROLE_WIDTH));
        cfg.lms_only   = 1'(get(image, MODE_LMS_ONLY_LSB, MODE_LMS_ONLY_WIDTH));
        cfg.echo_parts = 4'(get(image, MODE_ECHO_PARTS_LSB, MODE_ECHO_PARTS_WIDTH));
      end
      TGT_CAPTURE: begin
        cfg.capture_period = 16'(get(image, CAPTURE_PERIOD_LSB, CAPTURE_PERIOD_WIDTH));
        cfg.capture_auto   = get(image, CAPTURE_AUTO_LSB, CAPTURE_AUTO_WIDTH) != 0;
      end
      TGT_LIMIT: begin
        cfg.limit_blocks = 16'(get(image, LIMIT_BLOCKS_LSB, LIMIT_BLOCKS_WIDTH));
        cfg.agc_blocks   = 8'(get(image, LIMIT_AGC_BLOCKS_LSB, LIMIT_AGC_BLOCKS_WIDTH));
      end
      TGT_MSE_THRESH: begin
        cfg.mse_eq_threshold = MSE_W'(get(image, MSE_THRESH_EQ_LSB, MSE_THRESH_EQ_WIDTH));
        cfg.mse_jump_floor = MSE_W'(get(image, MSE_THRESH_FLOOR_LSB, MSE_THRESH_FLOOR_WIDTH)) <<
            FloorShift;
        cfg.mse_jump_ratio =
            JUMP_RATIO_W'(get(image, MSE_THRESH_RATIO_LSB, MSE_THRESH_RATIO_WIDTH));
      end
      TGT_MSE_MARGIN: begin
        cfg.capture_margin = MSE_W'(get(image, MSE_MARGIN_CAPTURE_LSB, MSE_MARGIN_CAPTURE_WIDTH));
        cfg.restore_margin = MSE_W'(get(image, MSE_MARGIN_RESTORE_LSB, MSE_MARGIN_RESTORE_WIDTH));
      end
      TGT_RESTORE: cfg.restore_window = 16'(get(image, RESTORE_WINDOW_LSB, RESTORE_WINDOW_WIDTH));
      TGT_FREEZE: begin
        cfg.hold_blocks  = 8'(get(image, FREEZE_HOLD_LSB, FREEZE_HOLD_WIDTH));
        cfg.freeze_limit = 16'(get(image, FREEZE_LIMIT_LSB, FREEZE_LIMIT_WIDTH));
      end
      TGT_AGC:     cfg.agc_target = AGC_W'(get(image, AGC_TARGET_LSB, AGC_TARGET_WIDTH));
      TGT_TIMING: begin
        cfg.phase_code = PHASE_W'(get(image, TIMING_PHASE_CODE_LSB, TIMING_PHASE_CODE_WIDTH));
        cfg.ted_target = TED_TARGET_W'(get(image, TIMING_TED_TARGET_LSB, TIMING_TED_TARGET_WIDTH));
        cfg.lock_threshold =
            16'(get(image, TIMING_LOCK_THRESHOLD_LSB, TIMING_LOCK_THRESHOLD_WIDTH));
      end
      TGT_DESKEW: begin
        cfg.deskew_delay[0] = 5'(get(image, DESKEW_PAIR0_LSB, DESKEW_PAIR0_WIDTH));
        cfg.deskew_delay[1] = 5'(get(image, DESKEW_PAIR1_LSB, DESKEW_PAIR1_WIDTH));
        cfg.deskew_delay[2] = 5'(get(image, DESKEW_PAIR2_LSB, DESKEW_PAIR2_WIDTH));
        cfg.deskew_delay[3] = 5'(get(image, DESKEW_PAIR3_LSB, DESKEW_PAIR3_WIDTH));
      end
      TGT_POLARITY:
      cfg.rx_invert = NUM_PAIRS'(get(image, POLARITY_INVERT_LSB, POLARITY_INVERT_WIDTH));
      TGT_GEAR: begin
        for (int index = 0; index < NUM_GEARS; index++) begin
          if (gear == GearWidth'(index)) begin
            cfg.gear[index].shift0 = 5'(get(image, GEAR_SHIFT0_LSB, GEAR_SHIFT0_WIDTH));
            cfg.gear[index].shift1 = 5'(get(image, GEAR_SHIFT1_LSB, GEAR_SHIFT1_WIDTH));
            cfg.gear[index].shift_track =
                5'(get(image, GEAR_SHIFT_TRACK_LSB, GEAR_SHIFT_TRACK_WIDTH));
            cfg.gear[index].dur0 = 8'(get(image, GEAR_DUR0_LSB, GEAR_DUR0_WIDTH));
            cfg.gear[index].dur1 = 8'(get(image, GEAR_DUR1_LSB, GEAR_DUR1_WIDTH));
          end
        end
      end
      default:     ;
    endcase
    return cfg;
  endfunction

  function automatic cfg_t cfg_reset_value();
    cfg_t cfg;
    cfg = '0;
    cfg = rw_apply(cfg, TGT_MODE, '0, MODE_RESET);
    cfg = rw_apply(cfg, TGT_CAPTURE, '0, CAPTURE_RESET);
    cfg = rw_apply(cfg, TGT_LIMIT, '0, LIMIT_RESET);
    cfg = rw_apply(cfg, TGT_MSE_THRESH, '0, MSE_THRESH_RESET);
    cfg = rw_apply(cfg, TGT_MSE_MARGIN, '0, MSE_MARGIN_RESET);
    cfg = rw_apply(cfg, TGT_RESTORE, '0, RESTORE_RESET);
    cfg = rw_apply(cfg, TGT_FREEZE, '0, FREEZE_RESET);
    cfg = rw_apply(cfg, TGT_AGC, '0, AGC_RESET);
    cfg = rw_apply(cfg, TGT_TIMING, '0, TIMING_RESET);
    cfg = rw_apply(cfg, TGT_DESKEW, '0, DESKEW_RESET);
    cfg = rw_apply(cfg, TGT_POLARITY, '0, POLARITY_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_ECHO), GEAR_ECHO_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_NEXT), GEAR_NEXT_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_FFE), GEAR_FFE_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_DFE), GEAR_DFE_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_TKP), GEAR_TKP_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_TKI), GEAR_TKI_RESET);
    cfg = rw_apply(cfg, TGT_GEAR, GearWidth'(GEAR_AGC), GEAR_AGC_RESET);
    return cfg;
  endfunction

  localparam cfg_t CfgReset = cfg_reset_value();

  function automatic word_t tap_word(logic [THP_COEF_W-1:0] coef);
    return word_t'($signed(coef));
  endfunction

  // DECODE
  target_e                  target;
  logic    [    PAIR_W-1:0] pair_index;
  logic    [  TapWidth-1:0] tap_index;
  logic    [ GearWidth-1:0] gear_index;
  logic    [APB_ADDR_W-1:0] pair_offset;

  assign pair_index = (acc_addr_i[15:RegionLsb] == THP_SHADOW_BASE_ADDR[15:RegionLsb] ||
                       acc_addr_i[15:RegionLsb] == DFE_TAP_BASE_ADDR[15:RegionLsb])
                    ? acc_addr_i[8:7] : acc_addr_i[5:4];
  assign tap_index = acc_addr_i[6:2];
  assign gear_index = acc_addr_i[4:2];

  // REGISTERS
  cfg_t cfg_q, cfg_d;
  cmd_t cmd_q, cmd_d;
  logic [NUM_IRQ-1:0] irq_status_q, irq_status_d;
  logic [NUM_IRQ-1:0] irq_enable_q, irq_enable_d;
  logic irq_q;
  logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] thp_q;

  // TAP SELECTION
  // Taps 24 to 31 are unmapped, so the select loops over the valid taps only and never reads
  // past an array. The gears are selected the same way in rw_image and rw_apply.
  logic [THP_COEF_W-1:0] thp_sel;
  logic [THP_COEF_W-1:0] dfe_sel;

  always_comb begin
    thp_sel = '0;
    dfe_sel = '0;
    for (int tap = 0; tap < THP_TAPS; tap++) begin
      if (tap_index == TapWidth'(tap)) begin
        thp_sel = thp_q[pair_index][tap];
        dfe_sel = dfe_taps_i[pair_index][tap];
      end
    end
  end

  assign pair_offset = {12'd0, acc_addr_i[3:2], 2'b00};

  always_comb begin
    target = TGT_NONE;
    if (acc_addr_i[15:RegionLsb] == THP_SHADOW_BASE_ADDR[15:RegionLsb]) begin
      target = (acc_addr_i[6:2] < 5'(THP_TAPS)) ? TGT_THP_SHADOW : TGT_NONE;
    end else if (acc_addr_i[15:RegionLsb] == DFE_TAP_BASE_ADDR[15:RegionLsb]) begin
      target = (acc_addr_i[6:2] < 5'(DFE_TAPS)) ? TGT_DFE_TAP : TGT_NONE;
    end else if (acc_addr_i[15:13] == SNAP_BASE_ADDR[15:13]) begin
      target = TGT_SNAP;
    end else if (acc_addr_i[15:PairBlockLsb] == PAIR_BASE_ADDR[15:PairBlockLsb]) begin
      unique case (pair_offset)
        PAIR_MSE_OFFSET:      target = TGT_PAIR_MSE;
        PAIR_MSE_LT_OFFSET:   target = TGT_PAIR_MSE_LT;
        PAIR_DC_OFFSET:       target = TGT_PAIR_DC;
        PAIR_AGC_GAIN_OFFSET: target = TGT_PAIR_AGC_GAIN;
        default:              target = TGT_NONE;
      endcase
    end else if (acc_addr_i[15:GearBlockLsb] == GEAR_BASE_ADDR[15:GearBlockLsb]) begin
      target = (acc_addr_i[4:2] < 3'(NUM_GEARS)) ? TGT_GEAR : TGT_NONE;
    end else begin
      unique case ({
        acc_addr_i[15:2], 2'b00
      })
        ID_ADDR:         target = TGT_ID;
        VERSION_ADDR:    target = TGT_VERSION;
        MODE_ADDR:       target = TGT_MODE;
        CMD_ADDR:        target = TGT_CMD;
        CAPTURE_ADDR:    target = TGT_CAPTURE;
        LIMIT_ADDR:      target = TGT_LIMIT;
        MSE_THRESH_ADDR: target = TGT_MSE_THRESH;
        MSE_MARGIN_ADDR: target = TGT_MSE_MARGIN;
        RESTORE_ADDR:    target = TGT_RESTORE;
        FREEZE_ADDR:     target = TGT_FREEZE;
        AGC_ADDR:        target = TGT_AGC;
        TIMING_ADDR:     target = TGT_TIMING;
        DESKEW_ADDR:     target = TGT_DESKEW;
        POLARITY_ADDR:   target = TGT_POLARITY;
        STATUS_ADDR:     target = TGT_STATUS;
        EPOCH_ADDR:      target = TGT_EPOCH;
        FREQ_ADDR:       target = TGT_FREQ;
        PHASE_ADDR:      target = TGT_PHASE;
        IRQ_STATUS_ADDR: target = TGT_IRQ_STATUS;
        IRQ_ENABLE_ADDR: target = TGT_IRQ_ENABLE;
        IRQ_RAW_ADDR:    target = TGT_IRQ_RAW;
        default:         target = TGT_NONE;
      endcase
    end
  end

  // READ IMAGES
  word_t status_word;
  word_t epoch_word;
  word_t cfg_word;  // current image of the addressed RW register
  word_t write_mask;
  word_t merged;
  word_t read_word;

  always_comb begin
    status_word = '0;
    status_word |= put(word_t'(status_i.state), STATUS_STATE_LSB, STATUS_STATE_WIDTH);
    status_word |= put(word_t'(status_i.rate), STATUS_RATE_LSB, STATUS_RATE_WIDTH);
    status_word |= put(word_t'(status_i.role), STATUS_ROLE_LSB, STATUS_ROLE_WIDTH);
    status_word |= put(
        word_t'(status_i.echo_parts), STATUS_ECHO_PARTS_LSB, STATUS_ECHO_PARTS_WIDTH
    );
    status_word |= put(word_t'(status_i.link_up), STATUS_LINK_UP_LSB, STATUS_LINK_UP_WIDTH);
    status_word |= put(
        word_t'(status_i.snap_valid), STATUS_SNAP_VALID_LSB, STATUS_SNAP_VALID_WIDTH
    );
    status_word |= put(word_t'(status_i.snap_busy), STATUS_SNAP_BUSY_LSB, STATUS_SNAP_BUSY_WIDTH);
    status_word |= put(word_t'(status_i.thp_armed), STATUS_THP_ARMED_LSB, STATUS_THP_ARMED_WIDTH);
    status_word |= put(
        word_t'(status_i.thp_precoding), STATUS_THP_PRECODING_LSB, STATUS_THP_PRECODING_WIDTH
    );
    status_word |= put(word_t'(status_i.freq_lock), STATUS_FREQ_LOCK_LSB, STATUS_FREQ_LOCK_WIDTH);
    status_word |= put(word_t'(status_i.freeze), STATUS_FREEZE_LSB, STATUS_FREEZE_WIDTH);
    status_word |= put(
        word_t'(status_i.modulo_active), STATUS_MODULO_ACTIVE_LSB, STATUS_MODULO_ACTIVE_WIDTH
    );
    epoch_word = put(word_t'(status_i.epoch), EPOCH_BLOCK_LSB, EPOCH_BLOCK_WIDTH) |
        put(word_t'(status_i.thp_swap_epoch), EPOCH_THP_SWAP_LSB, EPOCH_THP_SWAP_WIDTH);
  end

  always_comb begin
    if (target == TGT_IRQ_ENABLE) begin
      cfg_word = word_t'(irq_enable_q);
    end else begin
      cfg_word = rw_image(cfg_q, target, gear_index);
    end
  end

  always_comb begin
    unique case (target)
      TGT_ID: read_word = ID_VALUE;
      TGT_VERSION: read_word = VERSION_VALUE;
      TGT_STATUS: read_word = status_word;
      TGT_EPOCH: read_word = epoch_word;
      TGT_FREQ: read_word = word_t'(status_i.freq);
      TGT_PHASE: read_word = put(word_t'(status_i.phase), PHASE_CODE_LSB, PHASE_CODE_WIDTH);
      TGT_IRQ_STATUS: read_word = word_t'(irq_status_q);
      TGT_IRQ_RAW: read_word = word_t'(irq_event_i);
      TGT_PAIR_MSE: read_word = put(word_t'(mse_i[pair_index]), PAIR_MSE_LSB, PAIR_MSE_WIDTH);
      TGT_PAIR_MSE_LT: read_word = put(word_t'(mse_lt_i[pair_index]), PAIR_MSE_LSB, PAIR_MSE_WIDTH);
      TGT_PAIR_DC: read_word = word_t'($signed(dc_offset_i[pair_index]));
      TGT_PAIR_AGC_GAIN:
      read_word =
          put(word_t'(status_i.agc_gain[pair_index]), PAIR_AGC_GAIN_LSB, PAIR_AGC_GAIN_WIDTH);
      TGT_THP_SHADOW: read_word = tap_word(thp_sel);
      TGT_DFE_TAP: read_word = tap_word(dfe_sel);
      default: read_word = cfg_word;
    endcase
  end

  // WRITES
  logic writable;
  logic refuse;
  logic snap_start;

  assign write_mask = byte_mask(acc_strb_i);
  assign merged = (cfg_word & ~write_mask) | (acc_wdata_i & write_mask);

  always_comb begin
    unique case (target)
      TGT_MODE, TGT_CAPTURE, TGT_LIMIT, TGT_MSE_THRESH, TGT_MSE_MARGIN, TGT_RESTORE, TGT_FREEZE,
          TGT_AGC, TGT_TIMING, TGT_DESKEW, TGT_POLARITY, TGT_GEAR, TGT_IRQ_ENABLE,
          TGT_THP_SHADOW, TGT_CMD, TGT_IRQ_STATUS, TGT_SNAP:
      writable = 1'b1;
      default: writable = 1'b0;
    endcase
  end

  // A MODE write is checked on the merged word, so a byte write that leaves the partition
  // count out of range is refused as well.
  always_comb begin
    logic [MODE_ECHO_PARTS_WIDTH-1:0] parts;
    parts  = MODE_ECHO_PARTS_WIDTH'(get(merged, MODE_ECHO_PARTS_LSB, MODE_ECHO_PARTS_WIDTH));
    refuse = 1'b0;
    if (target == TGT_NONE) begin
      refuse = 1'b1;
    end else if (acc_write_i) begin
      refuse = !writable
            || (target == TGT_THP_SHADOW && status_i.thp_armed)
            || (target == TGT_MODE && (parts == 0 || parts > 4'(NUM_ECHO_PARTS)))
            || (target == TGT_SNAP && acc_strb_i != '1);
    end
  end

  logic do_write;
  assign do_write   = acc_valid_i && acc_write_i && !refuse;
  assign snap_start = acc_valid_i && target == TGT_SNAP && !refuse;

  always_comb begin
    cfg_d        = cfg_q;
    irq_enable_d = irq_enable_q;
    cmd_d        = '0;
    irq_status_d = irq_status_q;
    if (do_write) begin
      unique case (target)
        TGT_MODE, TGT_CAPTURE, TGT_LIMIT, TGT_MSE_THRESH, TGT_MSE_MARGIN, TGT_RESTORE,
            TGT_FREEZE, TGT_AGC, TGT_TIMING, TGT_DESKEW, TGT_POLARITY, TGT_GEAR:
        cfg_d = rw_apply(cfg_q, target, gear_index, merged);
        TGT_IRQ_ENABLE: irq_enable_d = merged[NUM_IRQ-1:0];
        TGT_CMD: begin
          cmd_d.start = get(acc_wdata_i & write_mask, CMD_START_LSB, CMD_START_WIDTH) != 0;
          cmd_d.proceed = get(acc_wdata_i & write_mask, CMD_PROCEED_LSB, CMD_PROCEED_WIDTH) != 0;
          cmd_d.stop = get(acc_wdata_i & write_mask, CMD_STOP_LSB, CMD_STOP_WIDTH) != 0;
          cmd_d.retrain = get(acc_wdata_i & write_mask, CMD_RETRAIN_LSB, CMD_RETRAIN_WIDTH) != 0;
          cmd_d.capture = get(acc_wdata_i & write_mask, CMD_CAPTURE_LSB, CMD_CAPTURE_WIDTH) != 0;
          cmd_d.thp_commit =
              get(acc_wdata_i & write_mask, CMD_THP_COMMIT_LSB, CMD_THP_COMMIT_WIDTH) != 0;
        end
        TGT_IRQ_STATUS: irq_status_d = irq_status_q & ~NUM_IRQ'(acc_wdata_i & write_mask);
        default: ;
      endcase
    end

    // An event in the cycle of a clearing write wins.
    irq_status_d = irq_status_d | irq_event_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= CfgReset;
      cmd_q        <= '0;
      irq_status_q <= '0;
      irq_enable_q <= NUM_IRQ'(IRQ_ENABLE_RESET);
      irq_q        <= 1'b0;
    end else begin
      cfg_q        <= cfg_d;
      cmd_q        <= cmd_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  // THP SHADOW
  // Only byte lanes 0 and 1 carry the 14-bit coefficient.
  logic thp_write;
  assign thp_write = do_write && target == TGT_THP_SHADOW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thp_q <= '0;
    end else if (thp_write) begin
      for (int tap = 0; tap < THP_TAPS; tap++) begin
        if (tap_index == TapWidth'(tap) && acc_strb_i[0]) begin
          thp_q[pair_index][tap][7:0] <= acc_wdata_i[7:0];
        end
        if (tap_index == TapWidth'(tap) && acc_strb_i[1]) begin
          thp_q[pair_index][tap][THP_COEF_W-1:8] <= acc_wdata_i[THP_COEF_W-1:8];
        end
      end
    end
  end

  // SNAPSHOT WINDOW
  logic                    snap_req_q;
  logic                    snap_we_q;
  logic  [SNAP_ADDR_W-1:0] snap_addr_q;
  word_t                   snap_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_req_q <= 1'b0;
    end else if (snap_start) begin
      snap_req_q <= 1'b1;
    end else if (snap_ack_i) begin
      snap_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snap_start) begin
      snap_we_q    <= acc_write_i;
      snap_addr_q  <= acc_addr_i[SNAP_ADDR_W+1:2];
      snap_wdata_q <= acc_wdata_i;
    end
  end

  // RESPONSE
  always_comb begin
    if (snap_req_q) begin
      acc_done_o  = snap_ack_i;
      acc_err_o   = snap_err_i;
      acc_rdata_o = snap_err_i ? '0 : snap_rdata_i;
    end else begin
      acc_done_o  = acc_valid_i && !snap_start;
      acc_err_o   = refuse;
      acc_rdata_o = (refuse || acc_write_i) ? '0 : read_word;
    end
  end

  // OUTPUTS
  assign cfg_o        = cfg_q;
  assign cmd_o        = cmd_q;
  assign irq_o        = irq_q;
  assign thp_shadow_o = thp_q;
  assign snap_req_o   = snap_req_q;
  assign snap_we_o    = snap_we_q;
  assign snap_addr_o  = snap_addr_q;
  assign snap_wdata_o = snap_wdata_q;

  logic unused_byte_addr;
  assign unused_byte_addr = ^acc_addr_i[1:0];

  // ASSERTIONS
  // The macro names its block, so all map checks are folded into one condition.
  function automatic bit resets_match();
    bit match = 1'b1;
    match &= rw_image(CfgReset, TGT_MODE, '0) == MODE_RESET;
    match &= rw_image(CfgReset, TGT_CAPTURE, '0) == CAPTURE_RESET;
    match &= rw_image(CfgReset, TGT_LIMIT, '0) == LIMIT_RESET;
    match &= rw_image(CfgReset, TGT_MSE_THRESH, '0) == MSE_THRESH_RESET;
    match &= rw_image(CfgReset, TGT_MSE_MARGIN, '0) == MSE_MARGIN_RESET;
    match &= rw_image(CfgReset, TGT_RESTORE, '0) == RESTORE_RESET;
    match &= rw_image(CfgReset, TGT_FREEZE, '0) == FREEZE_RESET;
    match &= rw_image(CfgReset, TGT_AGC, '0) == AGC_RESET;
    match &= rw_image(CfgReset, TGT_TIMING, '0) == TIMING_RESET;
    match &= rw_image(CfgReset, TGT_DESKEW, '0) == DESKEW_RESET;
    match &= rw_image(CfgReset, TGT_POLARITY, '0) == POLARITY_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_ECHO)) == GEAR_ECHO_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_NEXT)) == GEAR_NEXT_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_FFE)) == GEAR_FFE_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_DFE)) == GEAR_DFE_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_TKP)) == GEAR_TKP_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_TKI)) == GEAR_TKI_RESET;
    match &= rw_image(CfgReset, TGT_GEAR, GearWidth'(GEAR_AGC)) == GEAR_AGC_RESET;
    return match;
  endfunction

  localparam bit ResetsMatch = resets_match();

  localparam bit LayoutMatches =
      TAP_PAIR_STRIDE == 16'h0080 &&
      THP_SHADOW_BASE_ADDR[RegionLsb-1:0] == 0 &&
      DFE_TAP_BASE_ADDR[RegionLsb-1:0] == 0 &&
      PAIR_BASE_ADDR[PairBlockLsb-1:0] == 0 &&
      GEAR_BASE_ADDR[GearBlockLsb-1:0] == 0 &&
      DFE_TAPS == THP_TAPS &&
      PAIR_STRIDE == 16'h0010 &&
      SNAP_WORDS == 2 ** SNAP_ADDR_W &&
      SNAP_BASE_ADDR[12:0] == 0 &&
      MODE_ECHO_PARTS_WIDTH == 4 &&
      TAP_COEF_LSB == 0 &&
      TAP_COEF_WIDTH == THP_COEF_W &&
      FREQ_VALUE_LSB == 0 &&
      FREQ_VALUE_WIDTH == FREQ_W &&
      PAIR_DC_LSB == 0 &&
      PAIR_DC_WIDTH == DC_W &&
      MSE_THRESH_RATIO_WIDTH == JUMP_RATIO_W;

  localparam int unsigned IrqFieldBits =
      IRQ_DATA_UP_WIDTH + IRQ_TIMEOUT_WIDTH + IRQ_FALLBACK_WIDTH + IRQ_RESTORE_DONE_WIDTH +
      IRQ_RESTORE_REFUSED_WIDTH + IRQ_CAPTURE_DONE_WIDTH + IRQ_FREEZE_LIMIT_WIDTH +
      IRQ_THP_SWAP_WIDTH + IRQ_CLIP_WIDTH + IRQ_FREQ_LOCK_WIDTH + IRQ_MSE_CHECK_FAIL_WIDTH;

  localparam bit IrqMatches =
      IRQ_DATA_UP_LSB == 32'(IRQ_DATA_UP) &&
      IRQ_TIMEOUT_LSB == 32'(IRQ_TIMEOUT) &&
      IRQ_FALLBACK_LSB == 32'(IRQ_FALLBACK) &&
      IRQ_RESTORE_DONE_LSB == 32'(IRQ_RESTORE_DONE) &&
      IRQ_RESTORE_REFUSED_LSB == 32'(IRQ_RESTORE_REFUSED) &&
      IRQ_CAPTURE_DONE_LSB == 32'(IRQ_CAPTURE_DONE) &&
      IRQ_FREEZE_LIMIT_LSB == 32'(IRQ_FREEZE_LIMIT) &&
      IRQ_THP_SWAP_LSB == 32'(IRQ_THP_SWAP) &&
      IRQ_CLIP_LSB == 32'(IRQ_CLIP) &&
      IRQ_FREQ_LOCK_LSB == 32'(IRQ_FREQ_LOCK) &&
      IRQ_MSE_CHECK_FAIL_LSB == 32'(IRQ_MSE_CHECK_FAIL) &&
      IrqFieldBits == NUM_IRQ;

  localparam bit GearsMatch =
      GEAR_ECHO_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_ECHO) &&
      GEAR_NEXT_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_NEXT) &&
      GEAR_FFE_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_FFE) &&
      GEAR_DFE_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_DFE) &&
      GEAR_TKP_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_TKP) &&
      GEAR_TKI_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_TKI) &&
      GEAR_AGC_ADDR == GEAR_BASE_ADDR + 16'(4 * GEAR_AGC);

  localparam bit EnumsMatch =
      MODE_RATE_5G == 32'(RATE_5G) &&
      MODE_RATE_2G5 == 32'(RATE_2G5) &&
      MODE_ROLE_MASTER == 32'(ROLE_MASTER) &&
      MODE_ROLE_SLAVE == 32'(ROLE_SLAVE) &&
      STATUS_STATE_IDLE == 32'(ST_IDLE) &&
      STATUS_STATE_LISTEN == 32'(ST_LISTEN) &&
      STATUS_STATE_AGC == 32'(ST_AGC) &&
      STATUS_STATE_ECHO == 32'(ST_ECHO) &&
      STATUS_STATE_NEXT == 32'(ST_NEXT) &&
      STATUS_STATE_SILENT == 32'(ST_SILENT) &&
      STATUS_STATE_TIMING == 32'(ST_TIMING) &&
      STATUS_STATE_EQ == 32'(ST_EQ) &&
      STATUS_STATE_EXCHANGE == 32'(ST_EXCHANGE) &&
      STATUS_STATE_DATA == 32'(ST_DATA) &&
      STATUS_STATE_RESTORE == 32'(ST_RESTORE);

  localparam bit MapConsistent =
      ResetsMatch && LayoutMatches && IrqMatches && GearsMatch && EnumsMatch;

  `ABT_STATIC_ASSERT(MapConsistent, "register map constants disagree with abt_pkg or the decode")

  `ABT_ASSERT_IMPLY(acc_not_while_snap, acc_valid_i, !snap_req_q)
  `ABT_ASSERT_IMPLY(snap_ack_in_request, snap_ack_i, snap_req_q)
  `ABT_ASSERT_NEXT(snap_request_held, snap_req_q && !snap_ack_i, snap_req_q && $stable(snap_addr_q)
                   && $stable(snap_we_q) && $stable(snap_wdata_q))
  `ABT_ASSERT_NEXT(cmd_single_cycle, cmd_q != '0, cmd_q == '0)
  `ABT_ASSERT(irq_follows_status, irq_q == |(irq_status_q & irq_enable_q))
  `ABT_ASSERT_KNOWN(cfg_known, cfg_q)
  `ABT_ASSERT_KNOWN(snap_req_known, snap_req_q)
  `ABT_ASSERT_KNOWN(acc_done_known, acc_done_o)

endmodule

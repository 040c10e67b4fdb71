// Shared widths, formats, enums and inter-unit structs of the PHY DSP.
package abt_pkg;

  // GEOMETRY
  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned PAIR_W = 2;
  localparam int unsigned BLOCK_LEN = 64;  // symbols per block
  localparam int unsigned NUM_SLOTS = 64;  // spectrum slots, bins 0 and 64 share slot 0
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned CYCLE_W = 7;  // cycle within a block, 0..127 at 2.5G
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned TAG_EPOCH_W = 4;
  localparam int unsigned FFT_POINTS = 128;  // real points per transform

  // PARTITIONS AND LANES
  localparam int unsigned NUM_ECHO_PARTS = 8;
  localparam int unsigned NUM_NEXT_PER_SRC = 2;
  localparam int unsigned NUM_NEXT_PARTS = 6;
  localparam int unsigned NUM_PARTS = 14;  // per receive pair
  localparam int unsigned PART_W = 4;
  localparam int unsigned NUM_LANES = NUM_PAIRS * NUM_PARTS;  // 56 MAC lanes
  localparam int unsigned NUM_GRAD_LANES = NUM_LANES / 2;  // 28 gradient lanes
  localparam int unsigned UPDATE_DELAY_5G = 6;  // blocks, set by the transform and alignment latency
  localparam int unsigned UPDATE_DELAY_2G5 = 4;  // blocks, the one-block error buffer rules out 5
  localparam int unsigned FDL_DEPTH = NUM_ECHO_PARTS + UPDATE_DELAY_5G - 1;  // stored spectra per TX pair
  localparam int unsigned FDL_TAPS = FDL_DEPTH + 1;  // with the spectrum streaming in

  // Partition index p within a receive pair: 0..7 echo E0..E7, then
  // 8 + 2*s + d for NEXT source s (the other pairs in ascending order) at delay d.
  localparam int unsigned PART_NEXT_BASE = 8;

  // CONVERTER AND PCS FORMATS
  localparam int unsigned ADC_W = 12;  // two's complement ADC code
  localparam int unsigned DAC_W = 10;  // s4.5
  localparam int unsigned DAC_FRAC = 5;
  localparam int unsigned PHASE_W = 10;
  localparam int unsigned TED_TARGET_W = 6;  // timing detector target
  localparam int unsigned PAM_W = 4;  // level = 2*code - 15
  localparam int unsigned SOFT_W = 12;  // s4.7
  localparam int unsigned SOFT_FRAC = 7;
  localparam logic [PAM_W-1:0] TRAIN_CODE_LO = 4'd3;  // PAM2 training level -9
  localparam logic [PAM_W-1:0] TRAIN_CODE_HI = 4'd12;  // PAM2 training level +9
  localparam int unsigned PRECODE_LEAD = 512;  // RX strobes from announcement to first precoded symbol

  // EQUALIZER AND PRECODER FORMATS
  localparam int unsigned THP_TAPS = 24;
  localparam int unsigned THP_COEF_W = 14;  // s3.10 in symbol units
  localparam int unsigned THP_COEF_FRAC = 10;
  localparam int unsigned FFE_TAPS = 32;
  localparam int unsigned FFE_COEF_W = 16;  // s1.14
  localparam int unsigned FFE_COEF_FRAC = 14;
  localparam int unsigned DFE_TAPS = 24;

  // RECEIVE SAMPLE FORMATS
  localparam int unsigned RX_W = 12;  // DC-removed ADC sample, ADC LSB units
  localparam int unsigned R_W = 16;  // cancelled signal s11.4 in ADC LSB units
  localparam int unsigned R_FRAC = 4;
  localparam int unsigned EQ_IN_W = 17;  // AGC output and FFE input s5.11
  localparam int unsigned EQ_W = 16;  // s4.11 modulo range, slicer error and start input
  localparam int unsigned EQ_FRAC = 11;
  localparam int unsigned ERR_W = 16;  // error sample into the error FFT
  localparam int unsigned MSE_W = 16;  // u0.16 in squared symbol units
  localparam int unsigned JUMP_RATIO_W = 4;  // u2.2 jump level over the long-term MSE
  localparam int unsigned JUMP_RATIO_FRAC = 2;
  localparam int unsigned AGC_W = 12;  // u3.9 gain
  localparam int unsigned DC_W = 16;  // s11.4 offset
  localparam int unsigned FREQ_W = 20;  // timing frequency term

  // SPECTRAL FORMATS
  localparam int unsigned XF_W = 16;  // transform data component
  localparam int unsigned XF_EXP_W = 5;  // signed block exponent
  localparam int unsigned SPEC_W = 14;  // stored spectrum component
  localparam int unsigned COEF_W = 20;  // coefficient component
  localparam int unsigned COEF_FRAC = 17;  // coefficient s2.17, gain in ADC LSB per DAC LSB
  localparam int unsigned SERR_W = 16;  // scaled error component
  localparam int unsigned SNAP_TAP_W = 12;  // stored time-domain tap
  localparam int unsigned NUM_RES_STREAMS = 8;  // restore FFTs per block

  // REGISTER INTERFACE
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned SNAP_ADDR_W = 11;  // 32-bit word index into the snapshot window

  // ENUMS
  typedef enum logic {
    RATE_5G  = 1'b0,
    RATE_2G5 = 1'b1
  } rate_e;

  typedef enum logic {
    ROLE_MASTER = 1'b0,
    ROLE_SLAVE  = 1'b1
  } role_e;

  typedef enum logic [3:0] {
    ST_IDLE     = 4'd0,
    ST_LISTEN   = 4'd1,
    ST_AGC      = 4'd2,
    ST_ECHO     = 4'd3,
    ST_NEXT     = 4'd4,
    ST_SILENT   = 4'd5,
    ST_TIMING   = 4'd6,
    ST_EQ       = 4'd7,
    ST_EXCHANGE = 4'd8,
    ST_DATA     = 4'd9,
    ST_RESTORE  = 4'd10
  } seq_state_e;

  typedef enum logic [3:0] {
    XF_NONE     = 4'd0,
    XF_TX_FFT   = 4'd1,
    XF_OUT_IFFT = 4'd2,
    XF_ERR_FFT  = 4'd3,
    XF_CON_IFFT = 4'd4,
    XF_CON_FFT  = 4'd5,
    XF_CAP_IFFT = 4'd6,
    XF_RES_FFT  = 4'd7,
    XF_FFE_FFT  = 4'd8   // FFE taps on the constraint FFT path
  } xf_kind_e;

  typedef enum logic [2:0] {
    TIM_OFF       = 3'd0,  // phase code at its programmed value
    TIM_ACQUIRE   = 3'd1,
    TIM_HOLD_FREQ = 3'd2,  // frequency term held, phase tracks
    TIM_TRACK     = 3'd3,
    TIM_PHASE     = 3'd4   // frequency term held, proportional path on
  } tim_mode_e;

  typedef enum logic {
    ERR_CANCELLED = 1'b0,  // training: the cancelled signal r
    ERR_SLICER    = 1'b1   // data: slicer error of the same symbol
  } err_src_e;

  typedef enum logic [2:0] {
    GEAR_ECHO = 3'd0,
    GEAR_NEXT = 3'd1,
    GEAR_FFE  = 3'd2,
    GEAR_DFE  = 3'd3,
    GEAR_TKP  = 3'd4,
    GEAR_TKI  = 3'd5,
    GEAR_AGC  = 3'd6
  } gear_e;
  localparam int unsigned NUM_GEARS = 7;

  typedef enum logic [3:0] {
    IRQ_DATA_UP         = 4'd0,
    IRQ_TIMEOUT         = 4'd1,
    IRQ_FALLBACK        = 4'd2,
    IRQ_RESTORE_DONE    = 4'd3,
    IRQ_RESTORE_REFUSED = 4'd4,
    IRQ_CAPTURE_DONE    = 4'd5,
    IRQ_FREEZE_LIMIT    = 4'd6,
    IRQ_THP_SWAP        = 4'd7,
    IRQ_CLIP            = 4'd8,
    IRQ_FREQ_LOCK       = 4'd9,
    IRQ_MSE_CHECK_FAIL  = 4'd10
  } irq_e;
  localparam int unsigned NUM_IRQ = 11;

  // COMPLEX WORDS
  typedef struct packed {
    logic signed [XF_W-1:0] re;
    logic signed [XF_W-1:0] im;
  } xf_cplx_t;

  typedef struct packed {
    logic signed [SPEC_W-1:0] re;
    logic signed [SPEC_W-1:0] im;
  } spec_cplx_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_cplx_t;

  typedef struct packed {
    logic signed [SERR_W-1:0] re;
    logic signed [SERR_W-1:0] im;
  } serr_cplx_t;

  // TIME BASE
  // Issued by the sequencer, registered, to every unit.
  typedef struct packed {
    logic               sym_en;     // a symbol of every pair this cycle
    logic               blk_start;  // first cycle of a block
    logic [CYCLE_W-1:0] cycle;      // cycle within the block
    logic [EPOCH_W-1:0] epoch;      // block number
    rate_e              rate;       // rate of the running time base
  } timebase_t;

  // TRANSFORM JOBS AND STREAMS
  typedef struct packed {
    xf_kind_e               kind;
    logic [PAIR_W-1:0]      pair;
    logic [PART_W-1:0]      part;
    logic [TAG_EPOCH_W-1:0] epoch;
  } xf_tag_t;

  // One point per cycle. A spectrum is 64 slots in the transform's output
  // order (idx is the slot). A time-domain block is 64 complex points with
  // re = sample 2m and im = sample 2m+1 (idx is m).
  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic [SLOT_W-1:0]          idx;
    xf_cplx_t                   data;
    logic signed [XF_EXP_W-1:0] exp;
    xf_tag_t                    tag;
  } xf_stream_t;

  typedef coef_cplx_t [NUM_LANES-1:0] coef_word_t;  // lane = pair*14 + partition
  typedef spec_cplx_t [NUM_PAIRS-1:0][FDL_TAPS-1:0] fdl_word_t;  // [tx pair][delay]
  typedef logic signed [NUM_PAIRS-1:0][FDL_TAPS-1:0][XF_EXP_W-1:0] fdl_exp_t;
  typedef logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_t;  // s1.14 per pair

  // GEAR SCHEDULE
  typedef struct packed {
    logic [4:0] shift0;       // step shift of the first gear
    logic [4:0] shift1;       // step shift of the second gear
    logic [4:0] shift_track;  // step shift in DATA
    logic [7:0] dur0;         // first gear length in units of 16 blocks
    logic [7:0] dur1;         // second gear length in units of 16 blocks
  } gear_t;

  // SOFTWARE CONFIGURATION
  typedef struct packed {
    rate_e                              rate;
    role_e                              role;
    logic [3:0]                         echo_parts;  // active echo partitions at 5G, 1..8
    logic                               lms_only;  // no least-squares start in EQ
    gear_t [NUM_GEARS-1:0]              gear;
    logic [15:0]                        limit_blocks;  // per training state
    logic [7:0]                         agc_blocks;
    logic [MSE_W-1:0]                   mse_eq_threshold;
    logic [JUMP_RATIO_W-1:0]            mse_jump_ratio;
    logic [MSE_W-1:0]                   mse_jump_floor;
    logic [MSE_W-1:0]                   capture_margin;
    logic [MSE_W-1:0]                   restore_margin;
    logic [15:0]                        restore_window;  // blocks
    logic [7:0]                         hold_blocks;
    logic [15:0]                        freeze_limit;  // blocks
    logic                               capture_auto;
    logic [15:0]                        capture_period;  // blocks
    logic [AGC_W-1:0]                   agc_target;
    logic [PHASE_W-1:0]                 phase_code;
    logic signed [TED_TARGET_W-1:0]     ted_target;  // 2^8 detector LSBs
    logic [15:0]                        lock_threshold;
    logic [NUM_PAIRS-1:0][4:0]          deskew_delay;
    logic [NUM_PAIRS-1:0]               rx_invert;  // the cable swaps the wires of the pair
  } cfg_t;

  // Single-cycle commands from software.
  typedef struct packed {
    logic start;
    logic proceed;
    logic stop;
    logic retrain;
    logic capture;
    logic thp_commit;
  } cmd_t;

  // SEQUENCER CONTROL
  typedef struct packed {
    seq_state_e            state;
    rate_e                 rate;
    role_e                 role;
    logic [3:0]            echo_parts;
    logic                  tx_silent;
    logic                  dc_adapt;
    logic                  agc_adapt;
    logic                  echo_adapt;
    logic                  next_adapt;
    logic                  ffe_adapt;
    logic                  dfe_adapt;
    tim_mode_e             tim_mode;
    logic [4:0]            mu_echo;
    logic [4:0]            mu_next;
    logic [4:0]            mu_ffe;
    logic [4:0]            mu_dfe;
    logic [4:0]            mu_agc;
    logic [4:0]            tim_kp;
    logic [4:0]            tim_ki;
    logic [NUM_PAIRS-1:0]  freeze;
    err_src_e              err_src;
    logic                  pipe_restart;
    logic                  thp_disarm;
    logic                  dfe_export;
    logic                  restore_paths;  // restore streams own the output and error paths
    logic                  restore_abort;  // restore load stopped before its pass
    logic                  con_hold;  // no constraint launch or FFE borrow, capture ahead
  } ctl_t;

  // SNAPSHOT JOBS
  // Issued by the snapshot controller to the transform unit and the update.
  typedef struct packed {
    logic                   capture;  // capture slots active this block
    logic                   restore;  // restore slots active this block
    logic [PAIR_W-1:0]      pair;
    logic [PART_W-1:0]      part;
    logic [TAG_EPOCH_W-1:0] epoch;
    logic                   capture_fft;  // second capture on the constraint FFT path
    logic [PAIR_W-1:0]      pair_fft;
    logic [PART_W-1:0]      part_fft;
  } snap_job_t;

  // STATUS TO SOFTWARE
  typedef struct packed {
    seq_state_e                     state;
    logic [EPOCH_W-1:0]             epoch;
    rate_e                          rate;
    role_e                          role;
    logic [3:0]                     echo_parts;
    logic                           link_up;
    logic                           snap_valid;
    logic                           snap_busy;
    logic                           thp_armed;
    logic                           thp_precoding;
    logic [EPOCH_W-1:0]             thp_swap_epoch;
    logic                           freq_lock;
    logic signed [FREQ_W-1:0]       freq;
    logic [PHASE_W-1:0]             phase;
    logic [NUM_PAIRS-1:0]           freeze;
    logic [NUM_PAIRS-1:0]           modulo_active;
    logic [NUM_PAIRS-1:0][AGC_W-1:0] agc_gain;
  } status_t;

endpackage

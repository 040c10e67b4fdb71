// Internal formats and pipeline positions of the receive equalizer.
package abt_rxeq_pkg;

  import abt_pkg::*;

  // FFE
  // Ten taps ahead of the main cursor, because the reference cables sample one pair beside
  // a precursor of 0.5 to 0.6 whose inverse decays slowly. SLICER_LAG follows this tap.
  localparam int unsigned FFE_MAIN = 10;  // main-cursor tap, unity after init
  localparam int unsigned FFE_Y_W = 19;  // FFE output s7.11 in symbol units
  localparam int unsigned FFE_Y_FRAC = 11;
  localparam int unsigned FFE_ACC_W = FFE_COEF_W + 12;  // s1.26 LMS accumulator
  localparam int unsigned FFE_X_W = 15;  // s5.9 sample into the filter multipliers
  localparam int unsigned FFE_C_W = 14;  // s1.12 tap into the filter multipliers
  // The filter sum is scaled by 4, so eq_i carries a quarter of the level. The precoded
  // signal of the 100 m cable can peak near 31 in eq_i units at the held gain, beyond s4.11.
  localparam int unsigned FFE_GAIN_SHIFT = 2;

  // DFE
  localparam int unsigned DFE_ACC_W = THP_COEF_W + 10;  // s3.20 LMS accumulator
  localparam int unsigned DFE_SUM_W = THP_COEF_W + 8;  // s11.10 feedback partial sums
  localparam int unsigned CAND_W = FFE_Y_W + 5;  // s12.11 candidate before saturation

  // LMS DECIMATION
  localparam int unsigned LMS_PHASES = 8;  // each tap is updated once in 8 symbols

  // PIPELINE POSITIONS
  // Stages count symbol advances after x(n) is taken into the delay line.
  localparam int unsigned STAGE_DEC = 6;  // decision a(n) registered
  localparam int unsigned STAGE_OUT = 7;  // soft, code and error registered
  localparam int unsigned PRIME_SYMBOLS = 64;  // advances before outputs count as valid
  localparam int unsigned DESKEW_LATENCY = 2;  // cycles from deskew input to the common strobe
  localparam int unsigned STROBE_LAG = DESKEW_LATENCY + 1;  // cycles from output advance to strobe

  // START: CHANNEL IDENTIFICATION
  // The start's input saturates from the s5.11 equalizer input to s4.11.
  function automatic logic [EQ_W-1:0] start_sample(logic [EQ_IN_W-1:0] x);
    if (x[EQ_IN_W-1] == x[EQ_W-1]) return x[EQ_W-1:0];
    return x[EQ_IN_W-1] ? {1'b1, {(EQ_W - 1) {1'b0}}} : {1'b0, {(EQ_W - 1) {1'b1}}};
  endfunction

  // Lags -31 to 256 of the FFE input against the decisions, because the 100 m channel's
  // through response keeps a low-frequency tail to 256 symbols.
  localparam int unsigned ID_PRE = 31;  // lags ahead of the decided symbol
  localparam int unsigned ID_LAGS = 288;
  localparam int unsigned ID_INDEX_W = 9;
  localparam int unsigned ID_TAP_W = 20;  // s3.16 in the units of eq_i
  localparam int unsigned ID_TAP_FRAC = 16;
  localparam int unsigned ID_SUM_TAP_W = 15;  // s3.11 into the residual sum
  localparam int unsigned ID_STEP_SHIFT = 9;
  localparam int unsigned ID_WINDOW = 8192;  // symbols, the noise from the second half
  localparam int unsigned ID_DELAY = 3;  // advances from a symbol to its residual
  localparam int unsigned ID_NOISE_W = 35;  // sum of 4096 squares of s0.11

  // MSE
  localparam int unsigned MSE_SHIFT = 7;  // short-term average over 128 symbols
  localparam int unsigned MSE_LT_SHIFT = 13;  // long-term average over 8192 symbols

  // LOCK DETECTOR
  // A window of 8,192 decisions whose mean of y a is under half the training level while the
  // short-term MSE is under -6 dB belongs to a pair that makes its own decisions. A short-term
  // MSE at or above -1.25 dB is that of decisions which do not follow the partner at all.
  localparam int unsigned LOCK_WINDOW_SHIFT = 13;
  localparam int unsigned LOCK_Y_FRAC = 4;
  localparam int unsigned LOCK_Y_W = FFE_Y_W - FFE_Y_FRAC + LOCK_Y_FRAC;  // s7.4 mean of y a
  localparam int LOCK_CORR_MIN = 72;  // 4.5 levels
  localparam logic [MSE_W-1:0] LOCK_MSE_MAX = MSE_W'(16'h4000);
  localparam logic [MSE_W-1:0] UNTRAINED_MSE_MIN = MSE_W'(16'hC000);
  localparam int unsigned UNTRAINED_WINDOWS = 4;  // window ends in a row before a restart

  // START: SOLVER
  localparam int unsigned SOLVE_ITERATIONS = 48;
  localparam int unsigned SOLVE_LANES = 8;  // shared multipliers
  localparam int unsigned SOLVE_W = 22;  // vector mantissas, one exponent per vector
  localparam int unsigned SOLVE_R_W = 24;  // autocorrelation mantissas
  localparam int unsigned SOLVE_ACC_W = 56;  // products before normalization
  localparam int unsigned SOLVE_EXP_W = 14;
  // The identified lags -31 to 24 are kept for the target and the DFE span.
  localparam int unsigned SOLVE_SPAN = FFE_TAPS + DFE_TAPS;

  // START: SCHEDULE
  localparam int unsigned START_PASSES = 2;
  // Advances of a newly selected pair before its window opens, so that the identification's
  // history of ID_LAGS + ID_DELAY decisions holds that pair alone.
  localparam int unsigned START_PRIME = 320;
  // Advances after a load in which the LMS stays off, the delay from an error to its update
  localparam int unsigned START_FFE_HOLD = 10;
  localparam int unsigned START_DFE_HOLD = 6;

  typedef enum logic [4:0] {
    SolveIdle,
    SolvePeak,  // block exponent of the identified taps
    SolveAuto,  // autocorrelation
    SolveNoise,
    SolveNormAuto,
    SolveInit,
    SolveDotStart,
    SolveDfeSpan,  // DFE span times p
    SolveNormSpan,
    SolveProduct,  // A p
    SolveNormProduct,
    SolveDotCurve,  // p . A p
    SolveAlpha,
    SolveUpdateX,
    SolveNormX,
    SolveUpdateR,
    SolveNormR,
    SolveDotResidual,
    SolveBeta,
    SolveUpdateP,
    SolveNormP,
    SolveDfe,
    SolveOut
  } solve_state_e;

endpackage

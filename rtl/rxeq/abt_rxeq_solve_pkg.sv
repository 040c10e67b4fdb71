// Lane operations and word helpers shared by the parts of the equalizer start's solver.
package abt_rxeq_solve_pkg;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;

  // FORMATS
  localparam int LANES = SOLVE_LANES;
  localparam int GROUPS = FFE_TAPS / LANES;
  localparam int SPAN_GROUPS = DFE_TAPS / LANES;
  localparam int PROD_W = SOLVE_R_W + SOLVE_W;
  // Elementwise terms sit 46 bits under the top bit of the larger, so a lane result and every
  // accumulated autocorrelation product fit 48 bits.
  localparam int LANE_W = 48;
  localparam int signed ELEM_HEADROOM = 46;
  localparam int AUTO_W = 52;  // autocorrelation sums
  localparam int signed PROD_TOP = 2 * SOLVE_W - 2;  // top magnitude bit of a scalar times a vector
  localparam int unsigned PIPE_DEPTH = 4;  // cycles from the last issue to its dot sum
  localparam int GROUP_W = 3;
  localparam int DEST_W = 5;
  localparam int BASE_W = 6;  // first lag of the eight that the lanes read
  localparam int LAG_COUNT = 2 * FFE_TAPS - 1;  // autocorrelation lags -31 to 31

  typedef logic signed [SOLVE_ACC_W-1:0] wide_t;
  typedef logic signed [SOLVE_EXP_W-1:0] exp_t;

  typedef enum logic [1:0] {
    OpNone,
    OpDot,   // lane products summed into one result
    OpElem,  // one result per lane, scalar times vector plus vector
    OpAccum  // one product per lane added to its result
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [GROUP_W-1:0] group;
    logic [DEST_W-1:0] dest;
    logic first;
    logic last;
    logic write;  // a dot result goes to the wide result of dest
    logic negate;
    exp_t shift;  // of the products
    exp_t shift_add;  // of the elementwise addend
  } op_t;

  // HELPERS
  // v times 2^amount, with right shifts arithmetic and shifts past the width clamped
  function automatic wide_t scale(input wide_t v, input exp_t amount);
    localparam exp_t Width = exp_t'(SOLVE_ACC_W);
    if (amount >= Width) begin
      scale = '0;
    end else if (amount >= 0) begin
      scale = v <<< amount;
    end else if (-amount >= Width) begin
      scale = v >>> (SOLVE_ACC_W - 1);
    end else begin
      scale = v >>> (-amount);
    end
  endfunction

  // The same on a lane word, whose results the elementwise units keep in range.
  function automatic logic signed [LANE_W-1:0] scale_lane(input logic signed [LANE_W-1:0] v,
                                                          input exp_t amount);
    localparam exp_t Width = exp_t'(LANE_W);
    if (amount >= Width) begin
      scale_lane = '0;
    end else if (amount >= 0) begin
      scale_lane = v <<< amount;
    end else if (-amount >= Width) begin
      scale_lane = v >>> (LANE_W - 1);
    end else begin
      scale_lane = v >>> (-amount);
    end
  endfunction

  // v times 2^-amount, rounded to nearest and held within `width` bits. The rounding matters,
  // because truncated 18-bit vectors cost pair 1 of the 100 m channel 0.3 dB. A left and a
  // right shift are written apart, because the general shift of scale() would build both
  // directions twice.
  function automatic wide_t normalize(input wide_t v, input exp_t amount, input exp_t width);
    localparam exp_t Width = exp_t'(SOLVE_ACC_W);
    wide_t high;
    wide_t half;
    high = (wide_t'(1) <<< (width - exp_t'(1))) - wide_t'(1);
    if (amount <= 0) begin
      normalize = (-amount >= Width) ? '0 : v <<< (-amount);
    end else begin
      half = ((amount - exp_t'(1) >= Width) ? v >>> (SOLVE_ACC_W - 1) : v >>> (amount - exp_t'(1)))
          + wide_t'(1);
      normalize = half >>> 1;
      if (normalize > high) normalize = high;
    end
  endfunction

  function automatic logic [SOLVE_ACC_W-1:0] magnitude(input wide_t v);
    magnitude = v[SOLVE_ACC_W-1] ? ~v : v;
  endfunction

  function automatic exp_t lead(input logic [SOLVE_ACC_W-1:0] bits);
    lead = '0;
    for (int i = 0; i < SOLVE_ACC_W; i++) begin
      if (bits[i]) lead = exp_t'(i);
    end
  endfunction

  // v times 2^amount, rounded to nearest and saturated to `width` bits
  localparam int unsigned CONV_W = SOLVE_ACC_W + FFE_COEF_W;

  function automatic wide_t convert(input wide_t v, input exp_t amount, input exp_t width);
    logic signed [CONV_W-1:0] wide;
    logic signed [CONV_W-1:0] high;
    logic signed [CONV_W-1:0] low;
    high = (CONV_W'(1) <<< (width - exp_t'(1))) - CONV_W'(1);
    low  = -high - CONV_W'(1);
    if (amount < 0) begin
      wide = CONV_W'(scale(scale(v, amount + exp_t'(1)) + wide_t'(1), -exp_t'(1)));
    end else if (amount == 0) begin
      wide = CONV_W'(v);
    end else if (amount > width) begin
      wide = CONV_W'(v) <<< width;
    end else begin
      wide = CONV_W'(v) <<< amount;
    end
    if (wide > high) convert = wide_t'(high);
    else if (wide < low) convert = wide_t'(low);
    else convert = wide_t'(wide);
  endfunction

endpackage

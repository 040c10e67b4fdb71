// Detector of a training pair whose decisions no longer follow its input or are inverted.
module abt_rxeq_lock
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       run_i,
    input  logic                                       adv_i,
    input  logic signed [ FFE_Y_W-1:0]                 y_i,  // two advances late
    input  logic                                       decision_i,
    input  logic        [   MSE_W-1:0]                 mse_i,
    input  logic        [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps_i,
    input  logic                                       pinned_i,
    input  logic                                       inverted_i,  // the cable swaps the pair
    output logic signed [LOCK_Y_W-1:0]                 corr_o,
    output logic                                       corr_valid_o,
    output logic                                       lock_o,
    output logic                                       invert_o
);

  `include "abt_assert.svh"

  localparam int unsigned YDrop = FFE_Y_FRAC - LOCK_Y_FRAC;
  localparam int unsigned SumW = LOCK_Y_W + LOCK_WINDOW_SHIFT;
  localparam int unsigned CountW = LOCK_WINDOW_SHIFT;

  // FFE OUTPUT OF THE DECIDED SYMBOL
  // The decision is registered STAGE_DEC advances after its sample and the FFE
  // output three advances earlier, so the output waits three advances. It is taken
  // from the DFE's own delay, two advances on, to avoid a second copy of that delay.
  localparam int unsigned YLate = 2;
  localparam int unsigned YDelay = STAGE_DEC - 3 - YLate;

  logic signed [LOCK_Y_W-1:0] y_line_q[YDelay];

  always_ff @(posedge clk_i) begin
    if (adv_i) begin
      y_line_q[0] <= LOCK_Y_W'(y_i >>> YDrop);
      for (int i = 1; i < YDelay; i++) begin
        y_line_q[i] <= y_line_q[i-1];
      end
    end
  end

  // CORRELATION WITH THE DECISION
  // A pair that follows the partner has E[y a] near 9 levels whatever the
  // channel, because the feedback of past decisions does not correlate with
  // a white training symbol. A pair that makes its own decisions has no such
  // term, so its mean falls towards zero while its MSE can still be low.
  logic signed [LOCK_Y_W-1:0] term;
  logic signed [    SumW-1:0] sum;
  logic signed [    SumW-1:0] sum_q;
  logic signed [LOCK_Y_W-1:0] mean;
  logic        [  CountW-1:0] count_q;
  logic                       window_end;
  logic                       lock_q;

  // UNTRAINED PAIR
  // A pair whose MSE stays at the level of decisions that do not follow the partner for
  // UNTRAINED_WINDOWS window ends in a row restarts as well, whatever its mean. The count runs
  // from the entry to EQ and from each restart, so a restarted pair has that long to train.
  localparam int unsigned UntrainedW = $clog2(UNTRAINED_WINDOWS);

  logic                  untrained;
  logic                  stuck;
  logic                  stuck_q;  // the last restart was of an untrained pair, for the checks
  logic [UntrainedW-1:0] untrained_q;

  assign untrained = mse_i >= UNTRAINED_MSE_MIN;
  assign stuck     = untrained && (untrained_q == UntrainedW'(UNTRAINED_WINDOWS - 1));

  assign term       = decision_i ? y_line_q[YDelay-1] : -y_line_q[YDelay-1];
  assign sum        = sum_q + SumW'(term);
  assign mean       = LOCK_Y_W'(sum >>> LOCK_WINDOW_SHIFT);
  assign window_end = adv_i && (count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      corr_o       <= '0;
      corr_valid_o <= 1'b0;
      lock_q       <= 1'b0;
      stuck_q      <= 1'b0;
    end else begin
      corr_valid_o <= 1'b0;
      lock_q       <= 1'b0;
      stuck_q      <= 1'b0;
      if (!run_i) begin
        count_q <= '0;
      end else if (adv_i) begin
        count_q <= count_q + 1'b1;
        if (window_end) begin
          corr_o       <= mean;
          corr_valid_o <= 1'b1;
          lock_q       <= ((mean < LOCK_Y_W'(LOCK_CORR_MIN)) && (mse_i < LOCK_MSE_MAX)) || stuck;
          stuck_q      <= stuck;
        end
      end
    end
  end

  // No reset: the detector runs only once the pipeline is primed, so these clear first.
  always_ff @(posedge clk_i) begin
    if (!run_i) begin
      sum_q       <= '0;
      untrained_q <= '0;
    end else if (adv_i) begin
      sum_q <= window_end ? '0 : sum;
      if (window_end) begin
        untrained_q <= (untrained && !stuck) ? untrained_q + 1'b1 : '0;
      end
    end
  end

  // POLARITY
  // The detector compares one FFE tap per advance and keeps the largest magnitude of each sign
  // over the window. A settled pair is turned when the largest tap of the sign opposite to the
  // expected one exceeds the largest tap of the expected sign by more than a quarter. A pair
  // early in EQ can hold two taps of nearly equal size and opposite sign, and a bare comparison
  // of the two would turn a pair that decides right. A pinned pair is never turned.
  localparam int unsigned IndexW = $clog2(FFE_TAPS);

  logic signed [FFE_COEF_W-1:0] tap;
  logic        [  FFE_COEF_W:0] tap_size;
  logic        [  FFE_COEF_W:0] positive_q;
  logic        [  FFE_COEF_W:0] negative_q;
  logic        [  FFE_COEF_W:0] positive;
  logic        [  FFE_COEF_W:0] negative;
  logic                         wrong_sign;
  logic                         invert_q;

  assign tap        = taps_i[count_q[IndexW-1:0]];
  assign tap_size   = tap[FFE_COEF_W-1] ? -(FFE_COEF_W + 1)'(tap) : (FFE_COEF_W + 1)'(tap);
  assign positive   = (!tap[FFE_COEF_W-1] && tap_size > positive_q) ? tap_size : positive_q;
  assign negative   = (tap[FFE_COEF_W-1] && tap_size > negative_q) ? tap_size : negative_q;
  assign wrong_sign = inverted_i ? (positive > negative + (negative >> 2))
                                 : (negative > positive + (positive >> 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invert_q <= 1'b0;
    end else begin
      invert_q <= 1'b0;
      if (run_i && adv_i && window_end) begin
        invert_q <= wrong_sign && !pinned_i && (mean >= LOCK_Y_W'(LOCK_CORR_MIN))
            && (mse_i < LOCK_MSE_MAX);
      end
    end
  end

  // No reset, as for the sum above
  always_ff @(posedge clk_i) begin
    if (!run_i || (adv_i && window_end)) begin
      positive_q <= '0;
      negative_q <= '0;
    end else if (adv_i) begin
      positive_q <= positive;
      negative_q <= negative;
    end
  end

  // OUTPUTS
  // The actions are registered after the window end and dropped if the state has moved on.
  assign lock_o   = lock_q && run_i;
  assign invert_o = invert_q && run_i;

  // ASSERTIONS
  `ABT_STATIC_ASSERT(YDelay >= 1, "decision is not behind the FFE output", g_delay_failed)
  `ABT_ASSERT_KNOWN(a_control_known, {count_q, corr_valid_o, lock_o})
  `ABT_ASSERT_IMPLY(a_lock_at_window_end, lock_o, corr_valid_o)
  `ABT_ASSERT_IMPLY(a_lock_below_threshold, lock_o && !stuck_q, corr_o < LOCK_Y_W'(LOCK_CORR_MIN))
  `ABT_ASSERT_IMPLY(a_one_action, lock_o, !invert_o)
  `ABT_STATIC_ASSERT(FFE_TAPS == 2 ** IndexW && LOCK_WINDOW_SHIFT > IndexW,
                     "a window does not scan every tap", g_scan_failed)
  `ABT_COVER(c_lock, lock_o)
  `ABT_COVER(c_untrained, lock_o && stuck_q && (corr_o >= LOCK_Y_W'(LOCK_CORR_MIN)))
  `ABT_COVER(c_invert, invert_o)

endmodule

// Channel identification of one pair on its own training decisions, for the equalizer start.
module abt_rxeq_ident
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         valid_i,
    input  logic signed [      EQ_W-1:0] x_i,  // ID_PRE advances behind negative_i
    input  logic                         negative_i,
    input  logic        [ID_INDEX_W-1:0] index_i,
    output logic signed [  ID_TAP_W-1:0] tap_o,
    output logic        [ID_NOISE_W-1:0] noise_o,
    output logic                         done_o
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int unsigned Group1 = 8;  // taps summed in the first stage
  localparam int unsigned Count1 = ID_LAGS / Group1;
  localparam int unsigned Group2 = 6;
  localparam int unsigned Count2 = Count1 / Group2;
  localparam int unsigned Sum1W = ID_SUM_TAP_W + 3;
  localparam int unsigned Sum2W = Sum1W + 3;
  localparam int unsigned Sum3W = Sum2W + 3;
  localparam int unsigned ErrMagW = EQ_FRAC + 1;  // s0.11, larger residuals clip in the square
  localparam int unsigned SquareW = 2 * ErrMagW;
  localparam int unsigned CountW = $clog2(ID_WINDOW + 1);
  // The update shift is the step less the extra fraction bits of a tap over the input.
  localparam int unsigned StepShift = ID_STEP_SHIFT - (ID_TAP_FRAC - EQ_FRAC);
  localparam int unsigned HistW = ID_LAGS + ID_DELAY;

  localparam logic signed [Sum3W:0] ErrMax = (Sum3W + 1)'(2 ** (EQ_W - 1) - 1);
  localparam logic signed [Sum3W:0] ErrMin = -(Sum3W + 1)'(2 ** (EQ_W - 1));
  localparam logic signed [EQ_W-1:0] MagMax = EQ_W'(2 ** (ErrMagW - 1) - 1);
  localparam logic signed [EQ_W-1:0] MagMin = -EQ_W'(2 ** (ErrMagW - 1) - 1);

  // The last stage of the residual adds exactly six group sums.
  if (Count2 != 6) begin : g_stage_check
    $error("abt_rxeq_ident: the residual tree expects six second-stage sums");
  end

  // WINDOW
  logic [CountW-1:0] count_q;
  logic active;
  logic second_half;
  logic update;  // an advance inside the window

  assign active = count_q < CountW'(ID_WINDOW);
  assign update = valid_i && active;
  assign second_half = count_q >= CountW'(ID_WINDOW / 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= CountW'(ID_WINDOW);
    end else if (clear_i) begin
      count_q <= '0;
    end else if (update) begin
      count_q <= count_q + 1'b1;
    end
  end

  // CLOCK GATES
  // The history, the residual pipeline and the taps each take a gated clock on their own
  // enable in place of a hold select on every flop.
  logic clk_history;
  logic clk_residual;
  logic clk_taps;

  abt_clk_gate u_history_gate (
      .clk_i    (clk_i),
      .en_i     (valid_i),
      .test_en_i(1'b0),
      .clk_o    (clk_history)
  );

  abt_clk_gate u_residual_gate (
      .clk_i    (clk_i),
      .en_i     (clear_i || valid_i),
      .test_en_i(1'b0),
      .clk_o    (clk_residual)
  );

  abt_clk_gate u_taps_gate (
      .clk_i    (clk_i),
      .en_i     (clear_i || update),
      .test_en_i(1'b0),
      .clk_o    (clk_taps)
  );

  // HISTORY
  // Sign j of hist is the decision of the advance j back, so that tap j meets lag j - ID_PRE.
  // The sample arrives ID_PRE advances late for the same reason.
  logic [HistW-2:0] sign_q;
  logic [HistW-1:0] hist;

  assign hist = {sign_q, negative_i};

  // No reset: the start primes every window with more advances than the history holds.
  always_ff @(posedge clk_history) begin
    sign_q <= hist[HistW-2:0];
  end

  // RESIDUAL
  logic signed [ID_TAP_W-1:0] tap_q[ID_LAGS];
  logic signed [Sum1W-1:0] sum1_q[Count1];
  logic signed [Sum2W-1:0] sum2_q[Count2];
  logic signed [EQ_W-1:0] x1_q;
  logic signed [EQ_W-1:0] x2_q;
  logic signed [EQ_W-1:0] err_q;
  logic signed [Sum1W-1:0] sum1[Count1];
  logic signed [Sum2W-1:0] sum2[Count2];
  logic signed [Sum3W:0] err_wide;

  // Taps enter the sum in the input format. A negated tap is its complement plus one, and
  // the ones of a group are added with its last pair so that every stage is a balanced tree.
  logic signed [ID_SUM_TAP_W-1:0] term[ID_LAGS];
  logic signed [Sum1W-1:0] pair1[Count1][Group1/2];
  logic signed [Sum1W-1:0] pair2[Count1][Group1/4];
  logic [3:0] ones[Count1];
  logic signed [Sum2W-1:0] pair3[Count2][Group2/2];
  logic signed [Sum3W:0] total;

  always_comb begin
    for (int j = 0; j < ID_LAGS; j++) begin
      term[j] = $signed(tap_q[j][ID_TAP_W-1-:ID_SUM_TAP_W]) ^ {ID_SUM_TAP_W{hist[j]}};
    end
    for (int i = 0; i < Count1; i++) begin
      ones[i] = '0;
      for (int j = 0; j < Group1; j++) begin
        ones[i] = ones[i] + 4'(hist[i*Group1+j]);
      end
      for (int j = 0; j < Group1 / 2; j++) begin
        pair1[i][j] = Sum1W'(term[i*Group1+2*j]) + Sum1W'(term[i*Group1+2*j+1]);
      end
      for (int j = 0; j < Group1 / 4; j++) begin
        pair2[i][j] = pair1[i][2*j] + pair1[i][2*j+1];
      end
      sum1[i] = pair2[i][0] + pair2[i][1] + Sum1W'(ones[i]);
    end
    for (int i = 0; i < Count2; i++) begin
      for (int j = 0; j < Group2 / 2; j++) begin
        pair3[i][j] = Sum2W'(sum1_q[i*Group2+2*j]) + Sum2W'(sum1_q[i*Group2+2*j+1]);
      end
      sum2[i] = pair3[i][0] + pair3[i][1] + pair3[i][2];
    end
    total = ((Sum3W + 1)'(sum2_q[0]) + (Sum3W + 1)'(sum2_q[1])) +
        ((Sum3W + 1)'(sum2_q[2]) + (Sum3W + 1)'(sum2_q[3])) +
        ((Sum3W + 1)'(sum2_q[4]) + (Sum3W + 1)'(sum2_q[5]));
    err_wide = (Sum3W + 1)'(x2_q) - total;
  end

  // The residual pipeline and the taps need no reset, because a window always starts with a
  // clear and nothing reads them before it.
  always_ff @(posedge clk_residual) begin
    if (clear_i) begin
      sum1_q <= '{default: '0};
      sum2_q <= '{default: '0};
      x1_q   <= '0;
      x2_q   <= '0;
      err_q  <= '0;
    end else begin
      sum1_q <= sum1;
      sum2_q <= sum2;
      x1_q   <= x_i;
      x2_q   <= x1_q;
      if (err_wide > ErrMax) err_q <= ErrMax[EQ_W-1:0];
      else if (err_wide < ErrMin) err_q <= ErrMin[EQ_W-1:0];
      else err_q <= err_wide[EQ_W-1:0];
    end
  end

  // TAP UPDATE
  // The residual of an advance is ready ID_DELAY advances later, so each tap takes it with
  // the sign that the tree used then. The step and its negative are formed once, so that a
  // tap has one adder.
  logic signed [ID_TAP_W-1:0] step;
  logic signed [ID_TAP_W-1:0] step_neg;

  assign step = ID_TAP_W'(err_q >>> StepShift);
  assign step_neg = -step;

  always_ff @(posedge clk_taps) begin
    if (clear_i) begin
      tap_q <= '{default: '0};
    end else begin
      for (int j = 0; j < ID_LAGS; j++) begin
        tap_q[j] <= tap_q[j] + (hist[j+ID_DELAY] ? step_neg : step);
      end
    end
  end

  // NOISE
  logic signed [ErrMagW-1:0] mag;
  logic [SquareW-1:0] square;
  logic [ID_NOISE_W-1:0] noise_q;

  always_comb begin
    if (err_q > MagMax) mag = MagMax[ErrMagW-1:0];
    else if (err_q < MagMin) mag = MagMin[ErrMagW-1:0];
    else mag = err_q[ErrMagW-1:0];
  end

  assign square = $unsigned(SquareW'(mag) * SquareW'(mag));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_q <= '0;
    end else if (clear_i) begin
      noise_q <= '0;
    end else if (update && second_half) begin
      noise_q <= noise_q + ID_NOISE_W'(square);
    end
  end

  // OUTPUTS
  // The taps read as zero from reset until the first clear.
  logic zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= 1'b1;
    end else if (clear_i) begin
      zero_q <= 1'b0;
    end
  end

  assign tap_o   = zero_q ? '0 : tap_q[index_i];
  assign noise_o = noise_q;
  assign done_o  = !active;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_done_known, done_o)
  `ABT_ASSERT_KNOWN(a_noise_known, noise_o)
  `ABT_ASSERT_IMPLY(a_read_in_range, done_o, index_i < ID_INDEX_W'(ID_LAGS))
  `ABT_ASSERT_IMPLY(a_cleared_when_active, active, !zero_q)

endmodule

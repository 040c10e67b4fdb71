// Short- and long-term mean squared slicer error of one pair.
module abt_rxeq_mse
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic                    clear_i,
    input  logic signed [ERR_W-1:0] err_i,
    input  logic                    hold_lt_i,
    output logic        [MSE_W-1:0] mse_o,
    output logic        [MSE_W-1:0] mse_lt_o,
    output logic        [MSE_W-1:0] mse_block_o
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int unsigned MagW = EQ_FRAC + 1;  // s0.11, errors of one symbol unit or more clip
  localparam int unsigned SquareW = 2 * MagW;  // u0.22 with a spare top bit
  localparam int unsigned AccW = MSE_W + MSE_SHIFT;
  localparam int unsigned AccLtW = MSE_W + MSE_LT_SHIFT;
  localparam int unsigned BlockShift = $clog2(BLOCK_LEN);
  localparam int unsigned SumW = MSE_W + BlockShift;

  localparam logic signed [ERR_W-1:0] MagMax = ERR_W'(2 ** (MagW - 1) - 1);
  localparam logic signed [ERR_W-1:0] MagMin = -ERR_W'(2 ** (MagW - 1) - 1);

  // SQUARE
  logic signed [MagW-1:0] mag;
  logic [MSE_W-1:0] square;
  logic [MSE_W-1:0] square_q;
  logic square_valid_q;

  always_comb begin
    if (err_i > MagMax) mag = MagMax[MagW-1:0];
    else if (err_i < MagMin) mag = MagMin[MagW-1:0];
    else mag = err_i[MagW-1:0];
  end

  assign square = MSE_W'($unsigned(SquareW'(mag) * SquareW'(mag)) >> (SquareW - 2 - MSE_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= valid_i;
    end
  end

  // Read only behind a valid error, so it needs neither reset nor hold
  always_ff @(posedge clk_i) begin
    square_q <= square;
  end

  // AVERAGES
  logic [  AccW-1:0] acc_q;
  logic [AccLtW-1:0] acc_lt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q    <= '0;
      acc_lt_q <= '0;
    end else if (clear_i) begin
      acc_q    <= '0;
      acc_lt_q <= '0;
    end else if (square_valid_q) begin
      acc_q <= acc_q - (acc_q >> MSE_SHIFT) + AccW'(square_q);
      if (!hold_lt_i) begin
        acc_lt_q <= acc_lt_q - (acc_lt_q >> MSE_LT_SHIFT) + AccLtW'(square_q);
      end
    end
  end

  assign mse_o    = acc_q[AccW-1-:MSE_W];
  assign mse_lt_o = acc_lt_q[AccLtW-1-:MSE_W];

  // BLOCK MEAN
  // Plain mean of every 64 squares, counted from the last clear. A pair that
  // loses its signal for two blocks fills at least one of these windows.
  logic [BlockShift-1:0] count_q;
  logic [      SumW-1:0] sum_q;
  logic [      SumW-1:0] sum_next;
  logic [     MSE_W-1:0] block_q;

  assign sum_next = sum_q + SumW'(square_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      sum_q   <= '0;
      block_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      sum_q   <= '0;
      block_q <= '0;
    end else if (square_valid_q) begin
      count_q <= count_q + 1'b1;
      if (count_q == '1) begin
        sum_q   <= '0;
        block_q <= sum_next[SumW-1-:MSE_W];
      end else begin
        sum_q <= sum_next;
      end
    end
  end

  assign mse_block_o = block_q;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_mse_known, {mse_o, mse_lt_o, mse_block_o})

endmodule

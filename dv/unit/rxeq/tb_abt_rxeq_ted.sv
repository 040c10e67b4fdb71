// Testbench of the timing detector outputs of the equalizer slicer in data mode.
module tb_abt_rxeq_ted;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;

  localparam int Symbols = 20000;
  localparam int Latency = 4;  // edges from taking y_i to the detector outputs, that one included
  localparam int LevelUnit = 2 ** FFE_Y_FRAC;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4 * Symbols) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // DESIGN
  logic signed [FFE_Y_W-1:0] y = '0;
  logic init = 1'b1;
  logic fire = 1'b0;
  logic mod_active;
  logic signed [SOFT_W-1:0] soft_value;
  logic [PAM_W-1:0] code;
  logic signed [ERR_W-1:0] err;
  logic signed [SOFT_W+2:0] ted_sample;
  logic signed [PAM_W+1:0] ted_decision;
  logic [DFE_TAPS-1:0][THP_COEF_W-1:0] taps;

  abt_rxeq_dfe u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .adv_i         (1'b1),
      .primed_i      (1'b1),
      .y_i           (y),
      .init_i        (init),
      .load_i        (1'b0),
      .load_taps_i   ('0),
      .adapt_i       (1'b0),
      .mu_i          (5'd10),
      .mod_fire_i    (fire),
      .mod_clear_i   (1'b0),
      .mod_active_o  (mod_active),
      .decision_o    (),
      .y_late_o      (),
      .soft_o        (soft_value),
      .code_o        (code),
      .err_o         (err),
      .ted_sample_o  (ted_sample),
      .ted_decision_o(ted_decision),
      .taps_o        (taps)
  );

  // REFERENCE
  // The unwrapped decision is the nearest odd level of the FFE output, and the
  // sample is that output less the whole levels cut off by the saturation.
  function automatic void expected(input int z, output int decision, output int sample);
    int level = 2 * $floor(real'(z) / (2.0 * LevelUnit)) + 1;
    int clipped = (level > 31) ? 31 : ((level < -31) ? -31 : level);
    int rounded = int'($floor((real'(z) + 8.0) / 16.0));
    decision = clipped;
    sample   = rounded - 128 * (level - clipped);
    if (sample > 2 ** 14 - 1) sample = 2 ** 14 - 1;
  endfunction

  // STIMULUS
  int history[$];
  int errors = 0;
  int clipped_seen = 0;
  int compared = 0;

  abt_rand_pkg::abt_rand draws = new("ffe_outputs");

  // One draw a statement, since a simulator may take the operands of an expression in any order
  function automatic int draw();
    int kind;
    int sign;
    kind = draws.range(9);
    if (kind == 0) return draws.range(2 ** FFE_Y_W - 1) - 2 ** (FFE_Y_W - 1);
    if (kind == 1) begin
      sign = (draws.range(1) != 0) ? 1 : -1;
      return sign * (31 * LevelUnit + draws.range(2 * LevelUnit) - LevelUnit);
    end
    return draws.range(200 * LevelUnit) - 100 * LevelUnit;
  endfunction

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    init = 1'b0;
    fire = 1'b1;
    @(negedge clk);
    fire = 1'b0;
    if (mod_active !== 1'b1) begin
      $error("modulo mode not entered");
      errors++;
    end

    for (int n = 0; n < Symbols; n++) begin
      int value;
      value = draw();
      y = FFE_Y_W'(value);
      history.push_back(value);
      @(negedge clk);
      if (history.size() >= Latency) begin
        int decision;
        int sample;
        expected(history.pop_front(), decision, sample);
        compared++;
        if (decision == 31 || decision == -31) clipped_seen++;
        if (int'(ted_decision) != decision || int'(ted_sample) != sample) begin
          if (errors < 10) begin
            $error("symbol %0d: decision %0d sample %0d, expected %0d and %0d", n - Latency,
                   ted_decision, ted_sample, decision, sample);
          end
          errors++;
        end
      end
    end

    $display("%0d compared, %0d at a saturated decision, %0d errors", compared, clipped_seen,
             errors);
    if (clipped_seen < Symbols / 10) begin
      $error("too few saturated decisions");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

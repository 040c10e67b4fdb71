// Testbench of the decimated LMS of one FFE, tap for tap against the adaptation rules.
module tb_abt_rxeq_ffe;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;

  localparam int Cycles = 6000;
  localparam string TraceFile = "build/rxeq/ffe_lms_trace.txt";

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4 * Cycles) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // DESIGN
  logic adv = 1'b0;
  logic signed [EQ_IN_W-1:0] x = '0;
  logic signed [FFE_Y_W-1:0] y;
  logic signed [FFE_X_W-1:0] main;
  logic init = 1'b0;
  logic load = 1'b0;
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] load_taps = '0;
  logic adapt = 1'b0;
  logic [4:0] mu = 5'd11;
  logic signed [ERR_W-1:0] err = '0;
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] taps;

  abt_rxeq_ffe u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .adv_i         (adv),
      .x_i           (x),
      .y_o           (y),
      .main_o        (main),
      .init_i        (init),
      .load_i        (load),
      .load_taps_i   (load_taps),
      .adapt_i       (adapt),
      .pin_main_i    (1'b0),
      .pin_negative_i(1'b0),
      .mu_i          (mu),
      .err_i         (err),
      .taps_o        (taps)
  );

  // STIMULUS
  // Samples and errors are drawn for every cycle, advance or not, and the trace keeps the
  // value at each advance. Errors reach past the clip of [-2, 2) now and then.
  abt_rand_pkg::abt_rand draws = new("ffe_lms");

  // Each tap goes through a signed variable of its own, because $signed of an element of the
  // packed tap array printed 2^30 for a 16-bit tap under Verilator.
  function automatic string tap_value(int k);
    logic signed [FFE_COEF_W-1:0] tap;
    tap = taps[k];
    return (^tap === 1'bx) ? "x" : $sformatf("%0d", tap);
  endfunction

  task automatic drive_advance(int fd, bit advance);
    adv = advance;
    x   = EQ_IN_W'(int'(draws.range(32767)) - 16384);
    err = ERR_W'((draws.range(15) == 0) ? int'(draws.range(16383)) - 8192 :
                 int'(draws.range(4095)) - 2048);
    if (adv) $fdisplay(fd, "adv %0d %0d %0d", $signed(x), $signed(err), adapt);
    @(negedge clk);
    if (adv) begin
      $fwrite(fd, "taps");
      for (int k = 0; k < FFE_TAPS; k++) $fwrite(fd, " %s", tap_value(k));
      $fwrite(fd, "\n");
    end
  endtask

  initial begin
    int fd;
    int rc;
    void'($system("mkdir -p build/rxeq"));
    fd = $fopen(TraceFile, "w");
    if (fd == 0) begin
      $display("cannot write %s", TraceFile);
      $display("TEST FAILED");
      $fatal(1);
    end
    $fdisplay(fd, "mu %0d taps %0d", mu, FFE_TAPS);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // The unit starts every pair from the unit impulse, as on entry to LISTEN.
    init = 1'b1;
    adv  = 1'b1;
    @(negedge clk);
    init = 1'b0;

    // Advances without adaptation fill the delay line with traced samples.
    for (int c = 0; c < 64; c++) drive_advance(fd, 1'b1);

    // a random start, so that every tap moves from its own value
    adv = 1'b0;
    for (int k = 0; k < FFE_TAPS; k++) load_taps[k] = FFE_COEF_W'(int'(draws.range(16000)) - 8000);
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
    for (int k = 0; k < FFE_TAPS; k++) $fdisplay(fd, "load %0d %s", k, tap_value(k));

    adapt = 1'b1;
    for (int c = 0; c < Cycles; c++) drive_advance(fd, draws.range(3) != 0);
    adv = 1'b0;
    $fclose(fd);

    rc = $system({"python3 dv/unit/rxeq/check_ffe_lms.py ", TraceFile});
    if (rc != 0) begin
      $display("the taps do not follow the adaptation rules");
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

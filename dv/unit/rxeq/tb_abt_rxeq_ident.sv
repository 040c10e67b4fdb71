// Testbench of the channel identification of the equalizer start on a recorded 100 m channel.
module tb_abt_rxeq_ident;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_vectors_pkg::*;

  localparam int Prime = 320;  // advances before the clear, as in gen_ident_vectors.py
  localparam int Inputs = Prime + ID_WINDOW;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4 * Inputs + 20000) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // DESIGN
  logic clear = 1'b0;
  logic valid = 1'b0;
  logic signed [EQ_W-1:0] x = '0;
  logic negative = 1'b0;
  logic [ID_INDEX_W-1:0] index = '0;
  logic signed [ID_TAP_W-1:0] tap;
  logic [ID_NOISE_W-1:0] noise;
  logic done;

  abt_rxeq_ident u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .clear_i   (clear),
      .valid_i   (valid),
      .x_i       (x),
      .negative_i(negative),
      .index_i   (index),
      .tap_o     (tap),
      .noise_o   (noise),
      .done_o    (done)
  );

  // VECTORS
  logic [19:0] in_mem[Inputs];
  logic [ID_NOISE_W-1:0] ref_mem[ID_LAGS+1];
  int errors = 0;
  bit rate_2g5;

  // Inputs change at the falling edge, so that no process of the design races them. The sample
  // goes in ID_PRE advances after its decision, as the equalizer's delay line gives it.
  task automatic advance(input int n);
    if (rate_2g5) begin
      @(negedge clk);
      valid = 1'b0;
    end
    @(negedge clk);
    valid    = 1'b1;
    x        = (n >= ID_PRE) ? in_mem[n-ID_PRE][15:0] : '0;
    negative = in_mem[n][16];
  endtask

  task automatic idle();
    @(negedge clk);
    valid = 1'b0;
    clear = 1'b0;
  endtask

  task automatic check_taps(input string when, input bit zero);
    for (int j = 0; j < ID_LAGS; j++) begin
      logic signed [ID_TAP_W-1:0] want;
      @(negedge clk);
      index = ID_INDEX_W'(j);
      #0.1ns;
      want = zero ? '0 : ID_TAP_W'(ref_mem[j]);
      if (tap !== want) begin
        if (errors < 10) $display("%s: tap %0d is %0d, expected %0d", when, j, tap, want);
        errors++;
      end
    end
    if (noise !== (zero ? '0 : ref_mem[ID_LAGS])) begin
      $display("%s: noise is %0d, expected %0d", when, noise, zero ? '0 : ref_mem[ID_LAGS]);
      errors++;
    end
  endtask

  initial begin
    vector_options_t options;

    options  = read_options("build/rxeq/ident");
    rate_2g5 = options.rate_2g5;
    generate_vectors("gen_ident_vectors.py", "", script_args(options, 1'b1),
                     "vector generation or its model check");
    $readmemh({options.dir, "/ident_in.hex"}, in_mem);
    $readmemh({options.dir, "/ident_ref.hex"}, ref_mem);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (done !== 1'b1) begin
      $display("done is not set after reset");
      errors++;
    end

    // history, then one window
    for (int n = 0; n < Prime; n++) advance(n);
    idle();
    clear = 1'b1;
    for (int n = Prime; n < Inputs; n++) begin
      advance(n);
      clear = 1'b0;
      if (n > Prime && done !== 1'b0) begin
        $display("done set after %0d advances of the window", n - Prime);
        errors++;
        break;
      end
    end
    idle();
    if (done !== 1'b1) begin
      $display("done not set after the window");
      errors++;
    end

    // Further advances must leave the result alone.
    for (int n = 0; n < 64; n++) advance(n);
    idle();
    check_taps("end of window", 1'b0);

    // reset in the middle of a second window
    clear = 1'b1;
    idle();
    for (int n = Prime; n < Prime + 1000; n++) advance(n);
    idle();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (done !== 1'b1) begin
      $display("done not set after the reset");
      errors++;
    end
    check_taps("after reset", 1'b1);

    $display("%s, pair %0d, %0d taps compared twice, %0d mismatches", rate_2g5 ? "2.5G" : "5G",
             options.pair, ID_LAGS, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Testbench of the conjugate-gradient solver of the equalizer start on identified channels.
module tb_abt_rxeq_solve;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_vectors_pkg::*;

  localparam int MaxCycles = 40000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 4 * MaxCycles) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // DESIGN
  logic start = 1'b0;
  logic pin = 1'b0;
  logic swapped = 1'b0;  // the pair's wires swapped, with the pin at -1.0
  logic [ID_NOISE_W-1:0] noise = '0;
  logic [ID_INDEX_W-1:0] index;
  logic signed [ID_TAP_W-1:0] tap;
  logic busy;
  logic reading;
  logic done;
  logic signed [FFE_COEF_W-1:0] ffe[FFE_TAPS];
  logic signed [THP_COEF_W-1:0] dfe[DFE_TAPS];

  abt_rxeq_solve u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .pin_i(pin),
      .pin_negative_i(swapped),
      .noise_i(noise),
      .index_o(index),
      .tap_i(tap),
      .busy_o(busy),
      .reading_o(reading),
      .done_o(done),
      .ffe_o(ffe),
      .dfe_o(dfe)
  );

  // IDENTIFIED TAPS
  // The read is combinational, as the tap select of the identification is. Outside reading_o
  // the taps are unknown, because the identification may start its next window then.
  logic [ID_NOISE_W-1:0] in_mem[ID_LAGS+1];

  assign tap = (reading && index < ID_INDEX_W'(ID_LAGS)) ? ID_TAP_W'(in_mem[index]) : 'x;

  // RUNS
  int errors = 0;
  logic signed [FFE_COEF_W-1:0] ffe_first[FFE_TAPS];
  logic signed [THP_COEF_W-1:0] dfe_first[DFE_TAPS];

  task automatic run_solve(output int cycles, output int read_end);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 1;
    read_end = 0;
    while (!done) begin
      if (reading) read_end = cycles;
      @(negedge clk);
      cycles++;
      if (cycles > MaxCycles) begin
        $display("no result after %0d cycles", cycles);
        errors++;
        return;
      end
    end
  endtask

  // The solve must take the cycles of the model's schedule, and its reads must end in time for
  // the next window.
  task automatic check_schedule(int cycles, int read_end, int model_cycles, int model_read);
    if (cycles != model_cycles) begin
      $display("solve took %0d cycles, the model's schedule gives %0d", cycles, model_cycles);
      errors++;
    end
    if (read_end == 0 || read_end > model_read) begin
      $display("reads ended after %0d cycles, the model's schedule gives %0d", read_end,
               model_read);
      errors++;
    end
  endtask

  initial begin
    int fd;
    int cycles;
    int read_end;
    int model_cycles;
    int model_read;
    string args;
    vector_options_t options;

    options = read_options("build/rxeq/solve");
    args = script_args(options, 1'b1);
    pin  = $test$plusargs("pin");
    swapped = $test$plusargs("swapped");
    if (pin) args = {args, " --pin"};
    if (swapped) args = {args, " --swapped"};
    generate_vectors("gen_solve_vectors.py", "gen", args, "vector generation");
    $readmemh({options.dir, "/solve_in.hex"}, in_mem);
    noise = in_mem[ID_LAGS];
    fd = $fopen({options.dir, "/solve_cycles.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%d %d", model_cycles, model_read) != 2) begin
      $display("no solve schedule from the vector script");
      $display("TEST FAILED");
      $fatal(1);
    end
    $fclose(fd);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy !== 1'b0 || done !== 1'b0) begin
      $display("busy or done set after reset");
      errors++;
    end

    // first solve, scored against the model
    run_solve(cycles, read_end);
    $display("solve took %0d cycles, reads ended after %0d", cycles, read_end);
    check_schedule(cycles, read_end, model_cycles, model_read);
    fd = $fopen({options.dir, "/solve_out.hex"}, "w");
    for (int i = 0; i < FFE_TAPS; i++) begin
      $fdisplay(fd, "%04x", ffe[i]);
      ffe_first[i] = ffe[i];
    end
    for (int i = 0; i < DFE_TAPS; i++) begin
      $fdisplay(fd, "%04x", dfe[i]);
      dfe_first[i] = dfe[i];
    end
    $fclose(fd);
    // The pin of 1.0 leaves the solver as 9/4 of a rounded 4/9.
    if (pin && !swapped && (ffe[FFE_MAIN] > 16385 || ffe[FFE_MAIN] < 16383)) begin
      $display("pinned main tap is %0d, not 16384", ffe[FFE_MAIN]);
      errors++;
    end
    if (pin && swapped && (ffe[FFE_MAIN] > -16383 || ffe[FFE_MAIN] < -16385)) begin
      $display("pinned main tap is %0d, not -16384", ffe[FFE_MAIN]);
      errors++;
    end
    if (run_script("gen_solve_vectors.py", "check", args) != 0) begin
      $display("the solver's taps fail the model check");
      errors++;
    end

    // reset in the middle of a second solve, then a third must repeat the first
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (cycles / 2) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (busy !== 1'b0) begin
      $display("busy set after the reset");
      errors++;
    end
    run_solve(cycles, read_end);
    check_schedule(cycles, read_end, model_cycles, model_read);
    for (int i = 0; i < FFE_TAPS; i++) begin
      if (ffe[i] !== ffe_first[i]) begin
        $display("FFE tap %0d is %0d after the reset, %0d before", i, ffe[i], ffe_first[i]);
        errors++;
      end
    end
    for (int i = 0; i < DFE_TAPS; i++) begin
      if (dfe[i] !== dfe_first[i]) begin
        $display("DFE tap %0d is %0d after the reset, %0d before", i, dfe[i], dfe_first[i]);
        errors++;
      end
    end

    $display("%s, pair %0d%s%s, %0d mismatches", options.rate_2g5 ? "2.5G" : "5G", options.pair,
             pin ? ", main tap pinned" : "", swapped ? ", wires swapped" : "", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

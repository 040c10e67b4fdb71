// Testbench of the equalizer start of four pairs on a recorded 100 m channel.
module tb_abt_rxeq_start;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_vectors_pkg::*;

  localparam int MaxAdvances = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time zero, so every asynchronous reset sees an edge

  always #1.25ns clk = !clk;

  // DESIGN
  logic run = 1'b0;
  logic adv = 1'b0;
  logic signed [NUM_PAIRS-1:0][EQ_W-1:0] x = '0;
  logic [NUM_PAIRS-1:0] negative = '0;
  logic [NUM_PAIRS-1:0] load;
  logic [FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe;
  logic [DFE_TAPS-1:0][THP_COEF_W-1:0] dfe;
  logic [NUM_PAIRS-1:0] final_pairs;
  logic done;

  abt_rxeq_start u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .run_i     (run),
      .adv_i     (adv),
      .x_i       (x),
      .negative_i(negative),
      .pinned_i  ('0),
      .pin_negative_i('0),
      .restart_i ('0),
      .load_o    (load),
      .ffe_o     (ffe),
      .dfe_o     (dfe),
      .final_o   (final_pairs),
      .done_o    (done)
  );

  // STIMULUS
  logic [67:0] in_mem[MaxAdvances];
  int advances;  // advances presented so far
  int loads = 0;
  int errors = 0;
  int log_fd;
  bit rate_2g5;

  // Inputs change at the falling edge, so that no process of the design races them. The sample
  // goes in ID_PRE advances after its decision, as the equalizer's delay line gives it.
  always @(negedge clk) begin
    if (run && !done && advances < MaxAdvances) begin
      if (rate_2g5 && adv) begin
        adv = 1'b0;
      end else begin
        adv = 1'b1;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          x[p] = (advances >= ID_PRE) ? in_mem[advances-ID_PRE][16*p+:16] : '0;
          negative[p] = in_mem[advances][64+p];
        end
        advances++;
      end
    end else begin
      adv = 1'b0;
    end
  end

  // LOG
  // A clear in a cycle with an advance takes that advance into the history, so the window
  // starts with the next advance in either case.
  always @(posedge clk) begin
    if (rst_n && u_dut.clear) begin
      $fdisplay(log_fd, "window %0d %0d", u_dut.pair, advances);
    end
    if (rst_n && |load) begin
      string line;
      line = $sformatf("load %0d %0d", $clog2(load), advances);
      for (int i = 0; i < FFE_TAPS; i++) line = {line, $sformatf(" %04x", ffe[i])};
      for (int i = 0; i < DFE_TAPS; i++) line = {line, $sformatf(" %04x", dfe[i])};
      $fdisplay(log_fd, "%s", line);
      loads++;
      if (final_pairs !== (loads > NUM_PAIRS ? NUM_PAIRS'((1 << (loads - NUM_PAIRS)) - 1) : '0)) begin
        $display("final pairs %b after %0d loads", final_pairs, loads);
        errors++;
      end
    end
  end

  initial begin
    string args;
    vector_options_t options;

    rst_n = 1'b0;
    options  = read_options("build/rxeq/start");
    rate_2g5 = options.rate_2g5;
    args     = script_args(options, 1'b0);
    generate_vectors("gen_start_vectors.py", "gen", args, "vector generation");
    $readmemh({options.dir, "/start_in.hex"}, in_mem);
    log_fd   = $fopen({options.dir, "/start_log.txt"}, "w");
    advances = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run = 1'b1;
    wait (done === 1'b1 || advances >= MaxAdvances);
    // The log takes the last load at the next edge.
    repeat (2) @(negedge clk);
    $fclose(log_fd);
    if (done !== 1'b1) begin
      $display("the start was not done after %0d advances", advances);
      errors++;
    end else begin
      $display("the last load came after %0d advances", advances);
    end
    if (final_pairs !== '1) begin
      $display("final pairs %b at the end", final_pairs);
      errors++;
    end

    if (run_script("gen_start_vectors.py", "check", args) != 0) begin
      $display("the loads fail the model check");
      errors++;
    end

    // A run that ends restarts the schedule.
    run = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (done !== 1'b0 || final_pairs !== '0) begin
      $display("done or final pairs set after the run ended");
      errors++;
    end

    $display("%s, %0d loads, %0d mismatches", rate_2g5 ? "2.5G" : "5G", loads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

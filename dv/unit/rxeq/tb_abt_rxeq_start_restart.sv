// Testbench of the equalizer start when its run ends during a solve and starts again.
module tb_abt_rxeq_start_restart;

  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rand_pkg::*;

  // Figures of the receive equalizer note (Least-squares start)
  localparam int WindowAdvances = 8192;
  localparam int PrimeAdvances = 320;
  localparam int SolveCycles = 22892;
  localparam int FirstSolveStop = WindowAdvances + PrimeAdvances + 10000;  // inside the first solve
  localparam int WatchCycles = 10 * SolveCycles + WindowAdvances;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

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
  // Each pair sees PAM2 training symbols through a short channel with noise, in
  // s4.11 units of the equalizer input (a quarter of a level). Advances run in
  // every cycle, also while the start is stopped, as the equalizer's do. With
  // slow set they come in every second cycle, as at 2.5G. The sample goes in
  // ID_PRE advances after its decision, as the equalizer's delay line gives it.
  abt_rand symbol_draws = new("symbols");
  abt_rand noise_draws = new("noise");
  real previous[NUM_PAIRS];
  logic signed [EQ_W-1:0] line[NUM_PAIRS][ID_PRE+1] = '{default: '0};
  longint cycle = 0;
  bit slow = 1'b0;

  always @(negedge clk) begin
    cycle++;
    adv = rst_n && (!slow || cycle[0]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real sign;
      real value;
      sign = (symbol_draws.range(1) == 1) ? 1.0 : -1.0;
      value = 2.25 * (sign + (0.3 + 0.1 * p) * previous[p]) + 0.05 * noise_draws.gaussian();
      previous[p] = sign;
      if (adv) begin
        for (int i = ID_PRE; i > 0; i--) line[p][i] = line[p][i-1];
        line[p][0] = EQ_W'($rtoi(value * 2048.0));
      end
      x[p] = line[p][ID_PRE];
      negative[p] = sign < 0.0;
    end
  end

  // CHECKS
  int errors = 0;
  int loads_low = 0;
  longint restart_cycle = -1;
  longint first_load_cycle = -1;
  int first_load_pair = -1;
  int restart_loads[$];

  always @(posedge clk) begin
    if (rst_n && |load) begin
      $display("load of pair %0d at cycle %0d, run %b", $clog2(load), cycle, run);
      if (!run) loads_low++;
      if (run && restart_cycle >= 0) restart_loads.push_back($clog2(load));
      if (run && restart_cycle >= 0 && first_load_cycle < 0) begin
        first_load_cycle = cycle;
        first_load_pair  = $clog2(load);
      end
    end
  end

  initial begin
    int low_cycles;
    int stop_after;
    longint earliest;
    low_cycles = 16;
    stop_after = FirstSolveStop;
    void'($value$plusargs("stop_after=%d", stop_after));
    void'($value$plusargs("low_cycles=%d", low_cycles));
    for (int p = 0; p < NUM_PAIRS; p++) previous[p] = 1.0;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run = 1'b1;
    repeat (stop_after) @(negedge clk);

    // The state leaves EQ while the first solve runs, and enters it again later
    run = 1'b0;
    repeat (low_cycles) @(negedge clk);
    // A new training may also change the rate
    slow = $test$plusargs("slow_after");
    run = 1'b1;
    restart_cycle = cycle;
    $display("run low for %0d cycles, high again at cycle %0d", low_cycles, restart_cycle);
    for (int i = 0; i < WatchCycles && !done; i++) @(negedge clk);
    repeat (2) @(negedge clk);

    // A restarted start identifies window 0 of the new run before its first
    // load, which is therefore a solve of pair 0 that begins no earlier than the
    // window's close.
    earliest = restart_cycle + (slow ? 2 : 1) * WindowAdvances + SolveCycles;
    if (loads_low != 0) begin
      $display("%0d loads while the start was not running", loads_low);
      errors++;
    end
    if (first_load_cycle < 0) begin
      $display("no load within %0d cycles of the restart", WatchCycles);
      errors++;
    end else begin
      $display("first load after the restart: pair %0d, %0d cycles after it (earliest %0d)",
               first_load_pair, first_load_cycle - restart_cycle, earliest - restart_cycle);
      if (first_load_cycle < earliest || first_load_pair != 0) begin
        $display("the first load after the restart is not a solve of the new window 0");
        errors++;
      end
    end

    // The new run then gives its eight loads in window order and ends
    $display("loads after the restart, by pair: %p, done %b, final %b", restart_loads, done,
             final_pairs);
    if (restart_loads.size() != 2 * NUM_PAIRS) begin
      $display("%0d loads after the restart, %0d expected", restart_loads.size(), 2 * NUM_PAIRS);
      errors++;
    end else begin
      for (int i = 0; i < 2 * NUM_PAIRS; i++) begin
        if (restart_loads[i] != i % NUM_PAIRS) begin
          $display("load %0d after the restart went to pair %0d", i, restart_loads[i]);
          errors++;
        end
      end
    end
    if (done !== 1'b1 || final_pairs !== '1) begin
      $display("the restarted start did not end with every pair final");
      errors++;
    end

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule

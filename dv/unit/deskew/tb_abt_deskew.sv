// Testbench of the deskew buffers across power-up and clk_i resets.
module tb_abt_deskew;
  import abt_pkg::*;

  localparam int Depth = 32;
  localparam int RunSlots = 400;
  localparam int TimeoutCycles = 20000;

  typedef logic [SOFT_W+PAM_W-1:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;
  bit   rate_2g5;

  always #1.25ns clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > TimeoutCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 20) $display("ERROR: %s (cycle %0d)", message, cycles);
    end
  endtask

  // DUT

  timebase_t                             timebase;
  ctl_t                                  ctl;
  cfg_t                                  cfg;
  logic      [NUM_PAIRS-1:0][SOFT_W-1:0] soft_in;
  logic      [NUM_PAIRS-1:0][ PAM_W-1:0] code_in;
  logic                                  valid_in;
  logic      [NUM_PAIRS-1:0][SOFT_W-1:0] soft_out;
  logic      [NUM_PAIRS-1:0][ PAM_W-1:0] code_out;
  logic                                  strobe;
  logic                                  data_valid;

  abt_deskew u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .timebase_i  (timebase),
      .ctl_i       (ctl),
      .cfg_i       (cfg),
      .soft_i      (soft_in),
      .code_i      (code_in),
      .valid_i     (valid_in),
      .soft_o      (soft_out),
      .code_o      (code_out),
      .strobe_o    (strobe),
      .data_valid_o(data_valid)
  );

  // TIME BASE
  // Parked on the last cycle of a block with sym_en low during reset, block 0 from the first
  // edge after it.
  int block_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase.cycle     <= CYCLE_W'(block_len - 1);
      timebase.blk_start <= 1'b0;
      timebase.sym_en    <= 1'b0;
    end else begin
      automatic int next = (int'(timebase.cycle) + 1) % block_len;
      timebase.cycle     <= CYCLE_W'(next);
      timebase.blk_start <= next == 0;
      timebase.sym_en    <= !rate_2g5 || (next % 2 == 0);
    end
  end

  // SLOTS AND REFERENCE
  // A slot is the cycle after sym_en. The word of a slot is the input symbol with valid_i, and
  // zero without it. Strobe k since reset shows, for pair p, the word of slot k - D_p, or zero
  // when that slot lies before the reset.
  bit    slot = 1'b0;
  word_t written  [NUM_PAIRS][$];
  int    strobes = 0;
  int    zero_strobes = 0;
  int    data_strobes = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot <= 1'b0;
    else slot <= timebase.sym_en;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (slot) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          written[p].push_back(valid_in ? {soft_in[p], code_in[p]} : '0);
        end
      end
      if (strobe) begin
        automatic bit all_written = 1'b1;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          automatic int    source = strobes - int'(cfg.deskew_delay[p]);
          automatic word_t expected = (source >= 0) ? written[p][source] : '0;
          if (source < 0) all_written = 1'b0;
          check({soft_out[p], code_out[p]} === expected, $sformatf(
                "strobe %0d pair %0d: %h, expected %h (slot %0d)",
                strobes,
                p,
                {
                  soft_out[p], code_out[p]
                },
                expected,
                source
                ));
        end
        check(strobes < written[0].size(), "strobe without a slot");
        if (data_valid) check(all_written, "data_valid_o on a word not written since reset");
        if (all_written) data_strobes++;
        else zero_strobes++;
        strobes++;
      end
    end
  end

  // No strobe and no output data unknown outside reset
  always @(negedge clk) begin
    if (rst_n) begin
      check(!$isunknown({strobe, data_valid}), "unknown strobe or data valid");
      if (strobe) check(!$isunknown({soft_out, code_out}), "unknown data on a strobe");
    end
  end

  // STIMULUS
  // Symbols change at the negative edge of a slot, and valid_i drops now and then.
  abt_rand_pkg::abt_rand symbol_draws = new("symbols");
  abt_rand_pkg::abt_rand delay_draws = new("delays");

  always @(negedge clk) begin
    valid_in = slot && rst_n && (symbol_draws.range(7) != 0);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      soft_in[p] = SOFT_W'(symbol_draws.next32());
      code_in[p] = PAM_W'(symbol_draws.next32());
    end
  end

  task automatic run_slots(int count);
    int target = written[0].size() + count;
    while (written[0].size() < target) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Resets the model at the reset. The array keeps its words, which the outputs must not show.
  task automatic reset_pulse(realtime length);
    @(negedge clk);
    #0.1ns;
    rst_n    = 1'b0;
    valid_in = 1'b0;
    #(length);
    rst_n = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) written[p].delete();
    strobes = 0;
  endtask

  // MAIN

  initial begin
    rate_2g5  = $test$plusargs("rate_2g5");
    block_len = rate_2g5 ? 2 * BLOCK_LEN : BLOCK_LEN;
    cfg       = '0;
    ctl       = '0;
    ctl.state = ST_DATA;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cfg.deskew_delay[p] = 5'(delay_draws.range(Depth - 1, 1));
    end
    cfg.deskew_delay[delay_draws.range(NUM_PAIRS-1)] = 5'(Depth - 1);
    $display("rate %s, delays %0d %0d %0d %0d", rate_2g5 ? "2.5G" : "5G", cfg.deskew_delay[0],
             cfg.deskew_delay[1], cfg.deskew_delay[2], cfg.deskew_delay[3]);

    // power-up: the buffer array starts unknown
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run_slots(RunSlots);

    // a reset pulse shorter than a cycle, between two edges
    reset_pulse(0.9ns);
    run_slots(RunSlots);

    // a reset of several cycles
    reset_pulse(7.5ns);
    run_slots(RunSlots);

    $display("%0d strobes with every word written since reset, %0d with a zero word", data_strobes,
             zero_strobes);
    check(zero_strobes >= 3 * Depth - 3, "too few strobes before the buffers filled");
    check(data_strobes >= 3 * (RunSlots - Depth), "too few strobes after the buffers filled");
    $display("%0d errors", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule

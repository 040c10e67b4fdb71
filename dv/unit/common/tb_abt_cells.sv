// Testbench of the synchronizer, reset synchronizer and clock-gate wrappers.
module tb_abt_cells;

  localparam int Width = 3;
  localparam int Stages = 3;
  localparam logic [Width-1:0] ResetValue = 3'b101;
  localparam int Cycles = 2000;

  logic clk = 1'b0;
  logic rst_n;
  logic [Width-1:0] sync_d;
  logic [Width-1:0] sync_q;
  logic rst_sync_n;
  logic gate_en;
  logic gate_test_en;
  logic gated_clk;
  int errors = 0;

  always #1.25ns clk = !clk;

  abt_sync #(
      .WIDTH(Width),
      .STAGES(Stages),
      .RESET_VALUE(ResetValue)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  abt_rst_sync #(
      .STAGES(Stages)
  ) u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  abt_clk_gate u_clk_gate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(gate_test_en),
      .clk_o    (gated_clk)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("%t: %s", $time, message);
    end
  endtask

  // SYNCHRONIZER
  // The output must equal the input of Stages rising edges ago, and the reset value in reset.
  logic [Width-1:0] sync_history[Stages];
  int sync_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_edges = 0;
    end else begin
      for (int i = Stages - 1; i > 0; i--) begin
        sync_history[i] = sync_history[i-1];
      end
      sync_history[0] = sync_d;
      sync_edges++;
    end
  end

  always @(negedge clk) begin
    if (!rst_n && sync_q !== ResetValue) begin
      fail($sformatf("synchronizer shows %b in reset", sync_q));
    end
    if (rst_n && sync_edges >= Stages && sync_q !== sync_history[Stages-1]) begin
      fail($sformatf("synchronizer shows %b, expected %b", sync_q, sync_history[Stages-1]));
    end
  end

  // RESET SYNCHRONIZER
  // Assertion follows rst_n at once, and release comes exactly Stages rising edges later.
  int release_edges;

  always @(negedge rst_n) begin
    #1ps;
    if (rst_sync_n !== 1'b0) begin
      fail("reset synchronizer output stayed high after an asynchronous reset");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges = 0;
    end else begin
      release_edges++;
    end
  end

  always @(negedge clk) begin
    if (rst_sync_n !== (rst_n && release_edges >= Stages)) begin
      fail($sformatf("reset synchronizer output %b after %0d edges", rst_sync_n, release_edges));
    end
  end

  // CLOCK GATE
  // A gated pulse follows every rising edge at which the enable, sampled while the clock was
  // low, was set, and none other.
  logic enable_sampled;
  int   gated_pulses;
  int   expected_pulses;

  always @(negedge clk) begin
    #0.5ns enable_sampled = gate_en || gate_test_en;
  end

  always @(posedge gated_clk) begin
    gated_pulses++;
  end

  always @(posedge clk) begin
    if (enable_sampled) begin
      expected_pulses++;
    end
  end

  always @(gated_clk) begin
    if (gated_clk && !clk) begin
      fail("gated clock high while the clock is low");
    end
  end

  // STIMULUS
  // The enable changes while the clock is high as well as low, so a glitch would show.
  abt_rand_pkg::abt_rand draws;

  initial begin
    draws = new("cells");
    rst_n = 1'b0;
    sync_d = '0;
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    gated_pulses = 0;
    expected_pulses = 0;
    enable_sampled = 1'b0;
    #3.1ns rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #0.3ns sync_d = Width'(draws.next32());
      gate_en = draws.range(1);
      gate_test_en = (draws.range(9) == 0);
      #0.5ns;
      if (draws.range(3) == 0) begin
        gate_en = draws.range(1);
      end
      if (draws.range(99) == 0) begin
        #(draws.range(900) * 1ps) rst_n = 1'b0;
        #(draws.range(5000) * 1ps) rst_n = 1'b1;
      end
    end
    @(negedge clk);
    if (gated_pulses != expected_pulses || expected_pulses < Cycles / 4) begin
      fail($sformatf("%0d gated clock pulses, expected %0d", gated_pulses, expected_pulses));
    end
    $display("%0d gated pulses, %0d errors", gated_pulses, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule

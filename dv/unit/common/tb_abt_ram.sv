// Testbench of the RAM wrappers in flop and macro configurations.
module tb_abt_ram;

  localparam int Configs = 11;
  localparam int TimeoutCycles = 20000;

  logic clk = 1'b0;
  logic [Configs-1:0] done;
  int errors[Configs];

  always #1.25ns clk = !clk;

  // CONFIGURATIONS
  abt_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_1r1w_flops (
      .clk_i(clk),
      .done_o(done[0]),
      .errors_o(errors[0])
  );
  abt_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_1r1w_flops_limit (
      .clk_i(clk),
      .done_o(done[1]),
      .errors_o(errors[1])
  );
  abt_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_1r1w_64 (
      .clk_i(clk),
      .done_o(done[2]),
      .errors_o(errors[2])
  );
  abt_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(40)
  ) u_1r1w_128 (
      .clk_i(clk),
      .done_o(done[3]),
      .errors_o(errors[3])
  );
  abt_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(48)
  ) u_1r1w_256 (
      .clk_i(clk),
      .done_o(done[4]),
      .errors_o(errors[4])
  );
  abt_ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(24)
  ) u_1r1w_200 (
      .clk_i(clk),
      .done_o(done[5]),
      .errors_o(errors[5])
  );
  abt_ram_1r1w_check #(
      .DEPTH(320),
      .WIDTH(48)
  ) u_1r1w_320 (
      .clk_i(clk),
      .done_o(done[9]),
      .errors_o(errors[9])
  );
  abt_ram_1r1w_check #(
      .DEPTH(33),
      .WIDTH(38),
      .GATED(1'b1)
  ) u_1r1w_gated (
      .clk_i(clk),
      .done_o(done[10]),
      .errors_o(errors[10])
  );
  abt_ram_1p_check #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_1p_flops (
      .clk_i(clk),
      .done_o(done[6]),
      .errors_o(errors[6])
  );
  abt_ram_1p_check #(
      .DEPTH(256),
      .WIDTH(204)
  ) u_1p_256 (
      .clk_i(clk),
      .done_o(done[7]),
      .errors_o(errors[7])
  );
  abt_ram_1p_check #(
      .DEPTH(300),
      .WIDTH(20)
  ) u_1p_300 (
      .clk_i(clk),
      .done_o(done[8]),
      .errors_o(errors[8])
  );

  // MACRO CHOICE
  // The 320-word array must end in a 64-word bank. The reference fails to elaborate otherwise.
  // It is read at run time because a constant may not take a hierarchical reference.
  int small_bank_addr;

  assign small_bank_addr = $bits(
      u_1r1w_320.u_dut.g_macros.g_bank[2].g_tile[0].g_64x64.u_macro.raddr_in
  );

  // RESULT
  initial begin
    int total;
    fork
      wait (&done);
      repeat (TimeoutCycles) @(posedge clk);
    join_any
    total = 0;
    for (int i = 0; i < Configs; i++) begin
      total += errors[i];
    end
    if (small_bank_addr != 6) begin
      $display("320-word array: last bank is not 64 words deep");
      total++;
    end
    if (!(&done)) begin
      $display("timeout after %0d cycles", TimeoutCycles);
      total++;
    end
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", total);
      $fatal(1);
    end
  end

endmodule

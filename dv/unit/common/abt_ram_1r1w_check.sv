// Random traffic and a reference array for one abt_ram_1r1w configuration.
module abt_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CYCLES = 4000,
    parameter bit GATED = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                 rst_n;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;
  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;

  abt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .GATED(GATED)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem          [DEPTH];
  bit               ref_written      [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;
  bit               expect_collision;
  int               cycle;
  int               checks;
  int               collision_checks;

  abt_rand_pkg::abt_rand draws;  // one stream for each checked size

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'(draws.next32());
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_address();
    return AddrWidth'(draws.range(DEPTH - 1));
  endfunction

  // STIMULUS
  // Inputs change on the falling edge. A reset pulse in mid-run must leave the array intact.
  initial begin
    draws = new($sformatf("ram_1r1w_%0dx%0d", DEPTH, WIDTH));
    errors_o = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      if (!rst_n) begin
        rd_en = 1'b0;
        wr_en = 1'b0;
      end else if (cycle < 3 + DEPTH) begin
        rd_en   = 1'b0;
        wr_en   = 1'b1;
        wr_addr = AddrWidth'(cycle - 3);
        wr_data = random_word();
      end else begin
        rd_en   = (draws.range(99) < 70);
        wr_en   = (draws.range(99) < 60);
        rd_addr = random_address();
        wr_addr = (draws.range(99) < 30) ? rd_addr : random_address();
        wr_data = random_word();
      end
    end
    @(negedge clk_i);
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(negedge clk_i);
    if (checks < CYCLES / 2 || collision_checks < CYCLES / 20) begin
      $display("abt_ram_1r1w_check %0dx%0d: too few checks (%0d, %0d with a collision)", DEPTH,
               WIDTH, checks, collision_checks);
      errors_o++;
    end
    $display("abt_ram_1r1w_check %0dx%0d: %0d reads checked, %0d during a write, %0d errors",
             DEPTH, WIDTH, checks, collision_checks, errors_o);
    done_o = 1'b1;
  end

  // CHECK AND MODEL UPDATE
  // The read data of an edge is compared at the next edge, before the model applies the write.
  always @(posedge clk_i) begin
    if (expect_valid && rst_n) begin
      checks++;
      if (expect_collision) begin
        collision_checks++;
      end
      if (rd_data !== expected) begin
        errors_o++;
        if (errors_o <= 10) begin
          $display("abt_ram_1r1w_check %0dx%0d: read %h, expected %h%s", DEPTH, WIDTH, rd_data,
                   expected, expect_collision ? " (read during write)" : "");
        end
      end
    end
    if (!rst_n) begin
      expect_valid = 1'b0;
    end else begin
      if (rd_en) begin
        expected = ref_mem[rd_addr];
        expect_valid = ref_written[rd_addr];
        expect_collision = wr_en && (wr_addr == rd_addr);
      end
      if (wr_en) begin
        ref_mem[wr_addr] = wr_data;
        ref_written[wr_addr] = 1'b1;
      end
    end
  end

endmodule

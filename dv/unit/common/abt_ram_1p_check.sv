// Random traffic and a reference array for one abt_ram_1p configuration.
module abt_ram_1p_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 34,
    parameter int unsigned CYCLES = 4000,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                 rst_n;
  logic                 en;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  abt_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // REFERENCE
  logic [WIDTH-1:0] ref_mem      [DEPTH];
  bit               ref_written  [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expect_valid;
  int               cycle;
  int               checks;

  abt_rand_pkg::abt_rand draws;  // one stream for each checked size

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'(draws.next32());
    end
    return word;
  endfunction

  // STIMULUS
  initial begin
    draws = new($sformatf("ram_1p_%0dx%0d", DEPTH, WIDTH));
    errors_o = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      if (!rst_n) begin
        en = 1'b0;
      end else if (cycle < 3 + DEPTH) begin
        en = 1'b1;
        we = 1'b1;
        addr = AddrWidth'(cycle - 3);
        wdata = random_word();
      end else begin
        en = (draws.range(99) < 80);
        we = (draws.range(99) < 40);
        addr = AddrWidth'(draws.range(DEPTH - 1));
        wdata = random_word();
      end
    end
    @(negedge clk_i);
    en = 1'b0;
    @(negedge clk_i);
    if (checks < CYCLES / 4) begin
      $display("abt_ram_1p_check %0dx%0d: too few checks (%0d)", DEPTH, WIDTH, checks);
      errors_o++;
    end
    $display("abt_ram_1p_check %0dx%0d: %0d reads checked, %0d errors", DEPTH, WIDTH, checks,
             errors_o);
    done_o = 1'b1;
  end

  // CHECK AND MODEL UPDATE
  // Read data holds until the next read, and a write leaves it undefined.
  always @(posedge clk_i) begin
    if (expect_valid && rst_n) begin
      checks++;
      if (rdata !== expected) begin
        errors_o++;
        if (errors_o <= 10) begin
          $display("abt_ram_1p_check %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
    end
    if (!rst_n) begin
      expect_valid = 1'b0;
    end else if (en && we) begin
      ref_mem[addr] = wdata;
      ref_written[addr] = 1'b1;
      expect_valid = 1'b0;
    end else if (en) begin
      expected = ref_mem[addr];
      expect_valid = ref_written[addr];
    end
  end

endmodule

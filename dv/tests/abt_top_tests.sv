// Top-level tests of abt_top, run by name from the testbench.
package abt_top_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  typedef struct {
    string  channel;
    string  rate;
    bit     slave;
    real    ppm;
    bit     custom_skew;
    real    skew_ns[NUM_PAIRS];
    longint data_symbols;
    bit     check_switch;
    real    min_cancel_db;
    int     partner_train_blocks;
    bit     compare_model;
    int     start_cycles;    // clk_i cycles waited before CMD.START
    int     precode_offset;  // symbols added to the partner's first precoded symbol
    int     switch_window;   // strobes checked on each side of the precode switch
    bit     switch_only;     // data-mode symbol errors away from the switch are only reported
    int     data_windows;    // cancellation windows spread over DATA, the end window included
    bit     check_freeze;    // no pair frozen and every block end a healthy capture boundary
  } link_config_t;

  // Block state at a capture boundary, read back through the snapshot window
  typedef struct {
    longint block;                     // dump block of the capture boundary
    longint done_block;                // first dump block after the capture ended
    int     ffe[NUM_PAIRS][FFE_TAPS];
    int     agc[NUM_PAIRS];
    int     dc[NUM_PAIRS];
    int     mse_lt[NUM_PAIRS];
  } model_state_t;

  localparam int SNAP_HEADER_ROW = 240;
  localparam int SNAP_PAIR_RECORD = 56;
  localparam int SNAP_FFE_PER_ROW = 12;
  localparam real MODEL_SNR_TOLERANCE_DB = 0.5;  // per-pair slicer SNR against the model
  localparam string REQUIREMENT_CHANNEL = "ref100m";  // channel of the model requirement
  localparam real DATA_CANCEL_MARGIN_DB = 1.0;  // DATA cancellation below the end of NEXT
  // The TX turns from PAM2 to precoded PAM16 in EXCHANGE, at nearly the same power, so the
  // output level of the filter bank has nothing to settle in DATA, and a link test fails on a
  // saturated output slot from the first block of DATA on. Only the link tests of this package
  // take the check. The tone bursts of tx_peak (corner tests) are made to outgrow the level
  // that the output shift follows, so that test only reports its saturated slots and holds the
  // cancellation instead. The other corner, partition and review tests report them too.
  localparam int DATA_SATURATION_SETTLE_BLOCKS = 0;

  // Every test runs in a process of its own, which Verilator compiles as a coroutine of its own.
  // In a single coroutine the helpers inlined into every test made one C++ function of over
  // 150,000 lines, whose compile did not finish within half an hour.
  task automatic run(abt_env env, string name);
    link_config_t cfg;
    case (name)
      "reg_smoke":
      fork
        reg_smoke(env);
      join
      "reset_clk":
      fork
        reset_clk(env);
      join
      "reset_apb":
      fork
        reset_apb(env);
      join
      "reset_clk_release":
      fork
        reset_clk_release(env);
      join
      "random_init":
      fork
        random_init(env);
      join
      "x_init":
      fork
        x_init(env);
      join
      default: begin
        if (!link_preset(name, cfg)) fail({"unknown test ", name});
        else
          fork
            link(env, name, cfg);
          join
      end
    endcase
  endtask

  // REGISTER SMOKE TEST
  task automatic reg_smoke(abt_env env);
    watchdog_limit = 600_000;
    env.start();
    env.reset_both();
    identification(env);
    reset_values(env);
    read_back(env, 6);
    shadow_access(env);
    refused_accesses(env);
    snapshot_window(env);
    commands(env);
    clip_interrupt(env);
    random_traffic(env, 300);
  endtask

  task automatic identification(abt_env env);
    env.read_expect(REG_ID, ID_VALUE, '1, "ID");
    env.read_expect(REG_VERSION, VERSION_VALUE, '1, "VERSION");
    env.read_expect(REG_ID | 16'h3, ID_VALUE, '1, "ID, address bits 1:0 set");
    env.read_expect(REG_VERSION | 16'h2, VERSION_VALUE, '1, "VERSION, address bit 1 set");
  endtask

  task automatic reset_values(abt_env env);
    reg_desc_t regs[$];
    rw_registers(regs);
    foreach (regs[i])
      env.read_expect(regs[i].addr, regs[i].reset, '1, {regs[i].name, " reset value"});
    env.read_expect(REG_CMD, '0, '1, "CMD");
    env.read_expect(REG_IRQ_STATUS, '0, '1, "IRQ_STATUS reset value");
    env.read_expect(REG_STATUS, '0, 32'h0001_F00F, "STATUS after reset");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++)
      env.read_expect(shadow_addr(p, k), '0, '1, "THP shadow reset");
    end
  endtask

  // Value that a write leaves in an RW register.
  function automatic logic [31:0] merged(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                         logic [31:0] mask);
    logic [31:0] lanes;
    lanes = strobe_mask(strb) & mask;
    return (old & ~lanes) | (data & lanes);
  endfunction

  function automatic bit mode_legal(logic [31:0] value);
    return value[11:8] >= 1 && value[11:8] <= 8;
  endfunction

  task automatic write_model(abt_env env, ref reg_desc_t regs[$], ref logic [31:0] model[$],
                             input int i, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] next;
    logic [31:0] rdata;
    apb_resp_e resp;
    next = merged(model[i], data, strb, regs[i].mask);
    env.raw(1'b1, regs[i].addr, data, strb, rdata, resp);
    if (regs[i].addr == REG_MODE && !mode_legal(next)) begin
      if (resp != APB_ERROR) fail($sformatf("MODE write 0x%08h strobe %b not refused", data, strb));
      return;
    end
    if (resp != APB_OKAY) begin
      fail($sformatf("%s write 0x%08h strobe %b: %s", regs[i].name, data, strb, resp.name()));
      return;
    end
    model[i] = next;
  endtask

  task automatic read_back(abt_env env, int passes);
    reg_desc_t regs[$];
    logic [31:0] model[$];
    logic [31:0] data;
    logic [3:0] strb;
    rw_registers(regs);
    foreach (regs[i]) model.push_back(regs[i].reset);
    for (int pass = 0; pass < passes; pass++) begin
      foreach (regs[i]) begin
        data = rand32();
        if (regs[i].addr == REG_MODE && rand_range(3) != 0)
          data[11:8] = 4'(rand_range(8, 1));
        strb = (pass < 2) ? 4'hF : 4'(rand32());
        if (pass == 2 && i == 0) strb = 4'h0;
        write_model(env, regs, model, i, data, strb);
        if (rand_range(1))
          env.read_expect(regs[i].addr, model[i], '1, {regs[i].name, " read back"});
      end
      foreach (regs[i]) env.read_expect(regs[i].addr, model[i], '1, {regs[i].name, " read back"});
    end

    // back to reset values for the tests that follow
    foreach (regs[i]) env.write(regs[i].addr, regs[i].reset);
  endtask

  task automatic shadow_access(abt_env env);
    int          coef  [NUM_PAIRS][THP_TAPS];
    int          pair;
    int          tap;
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [15:0] raw14;
    foreach (coef[p, k]) coef[p][k] = 0;
    repeat (60) begin
      pair  = rand_range(NUM_PAIRS - 1);
      tap   = rand_range(THP_TAPS - 1);
      data  = rand32();
      strb  = 4'(rand32());
      raw14 = 16'(coef[pair][tap]);
      if (strb[0]) raw14[7:0] = data[7:0];
      if (strb[1]) raw14[13:8] = data[13:8];
      env.write(shadow_addr(pair, tap), data, strb);
      coef[pair][tap] = sext(32'(raw14[13:0]), THP_COEF_W);
      env.read_expect(shadow_addr(pair, tap), 32'(coef[pair][tap]), '1, "THP shadow read back");
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        env.read_expect(shadow_addr(p, k), 32'(coef[p][k]), '1, "THP shadow");
        env.write(shadow_addr(p, k), '0);
      end
    end
  endtask

  task automatic refused_accesses(abt_env env);
    logic [15:0] read_only[$];
    logic [15:0] unmapped [$];
    logic [31:0] original;
    logic [31:0] mode;
    logic [ 3:0] illegal  [4] = '{4'd0, 4'd9, 4'd12, 4'd15};

    // read-only words
    read_only = '{
        REG_ID,
        REG_VERSION,
        REG_STATUS,
        REG_EPOCH,
        REG_FREQ,
        REG_PHASE,
        REG_IRQ_RAW,
        REG_PAIR,
        REG_PAIR + 16'h4,
        REG_PAIR + 16'h8,
        REG_PAIR + 16'h3C,
        dfe_addr(0, 0),
        dfe_addr(3, 23)
    };
    foreach (read_only[i]) env.expect_error(1'b1, read_only[i], 32'hFFFF_FFFF);
    env.read_expect(REG_ID, ID_VALUE, '1, "ID after a refused write");
    env.read_expect(REG_VERSION, VERSION_VALUE, '1, "VERSION after a refused write");
    env.read_expect(dfe_addr(0, 0), '0, '1, "DFE tap after a refused write");

    // holes in the map
    unmapped = '{
        16'h0008,
        16'h000C,
        16'h005C,
        16'h0060,
        16'h007C,
        16'h009C,
        16'h00A0,
        16'h00BC,
        16'h0100,
        16'h0200,
        16'h03FC,
        16'h0460,
        16'h047C,
        16'h04E0,
        16'h05E0,
        16'h0660,
        16'h07E0,
        16'h0800,
        16'h1000,
        16'h1FFC,
        16'h4000,
        16'h8000,
        16'hFFFC
    };
    foreach (unmapped[i]) begin
      env.expect_error(1'b0, unmapped[i]);
      env.expect_error(1'b1, unmapped[i], rand32());
    end

    // partition counts outside 1..8
    env.read(REG_MODE, original);
    foreach (illegal[i]) begin
      mode = original;
      mode[11:8] = illegal[i];
      env.expect_error(1'b1, REG_MODE, mode);
    end
    env.read_expect(REG_MODE, original, '1, "MODE after refused partition counts");
  endtask

  task automatic snapshot_window(abt_env env);
    logic [15:0] row_base;
    logic [31:0] words[8];
    logic [31:0] expected;

    // an unused row of the store
    row_base = REG_SNAP + 16'(4 * 8 * 250);
    env.expect_error(1'b1, row_base, 32'h1234_5678, 4'b0111);
    env.expect_error(1'b1, row_base, 32'h1234_5678, 4'b1000);
    foreach (words[w]) begin
      words[w] = rand32();
      env.write(row_base + 16'(4 * w), words[w]);
    end
    foreach (words[w]) begin
      expected = (w < 6) ? words[w] : (w == 6) ? (words[w] & 32'hFFF) : '0;
      env.read_expect(row_base + 16'(4 * w), expected, '1, $sformatf("snapshot window word %0d", w
                      ));
    end
  endtask

  task automatic commands(abt_env env);
    bit reached;
    env.write(REG_MODE, 32'h0000_0500);
    env.command(CMD_START);
    env.wait_state(ST_AGC, 4 * 64, reached);
    env.read_expect(REG_STATUS, 32'h0000_0502, 32'h0000_0F3F, "STATUS in AGC as a master at 5G");
    env.read_expect(REG_CMD, '0, '1, "CMD after a command");
    env.command(CMD_STOP);
    env.wait_state(ST_IDLE, 4 * 64, reached);
    env.read_expect(REG_STATUS, 32'h0, 32'h0000_000F, "STATUS after STOP");
    env.write(REG_MODE, 32'h0000_0800);
  endtask

  task automatic clip_interrupt(abt_env env);
    logic [31:0] data;
    int          rises;
    env.write(REG_IRQ_ENABLE, '0);
    env.write(REG_IRQ_STATUS, 32'h7FF);
    env.read_expect(REG_IRQ_STATUS, '0, 32'h100, "IRQ_STATUS.CLIP after clearing");

    // clipping on pair 1, held while IRQ_RAW is read
    env.frontend.override_value[1] = 2047;
    env.frontend.override_on[1] = 1'b1;
    env.symbols(8);
    env.read_expect(REG_IRQ_RAW, 32'h100, 32'h100, "IRQ_RAW.CLIP while clipping");
    env.frontend.override_on[1] = 1'b0;
    env.symbols(16);
    env.read_expect(REG_IRQ_RAW, '0, 32'h100, "IRQ_RAW.CLIP after clipping");
    env.read_expect(REG_IRQ_STATUS, 32'h100, 32'h100, "IRQ_STATUS.CLIP latched");
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high with the interrupt disabled");

    // enable, then clear
    rises = env.irq_monitor.rises;
    env.write(REG_IRQ_ENABLE, 32'h100);
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b1, "irq_o low with CLIP latched and enabled");
    check(env.irq_monitor.rises == rises + 1, "irq_o did not rise exactly once when enabled");
    env.write(REG_IRQ_STATUS, 32'h0);
    env.write(REG_IRQ_STATUS, 32'h100, 4'b1101);
    env.read_expect(REG_IRQ_STATUS, 32'h100, 32'h100,
                    "IRQ_STATUS.CLIP after writes that do not clear");
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b1, "irq_o fell without a clearing write");
    env.write(REG_IRQ_STATUS, 32'h100, 4'b0010);
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high after CLIP was cleared");
    env.read_expect(REG_IRQ_STATUS, '0, 32'h100, "IRQ_STATUS.CLIP after clearing");

    // the other rail on pair 3
    env.frontend.override_value[3] = -2048;
    env.frontend.override_on[3] = 1'b1;
    env.symbols(1);
    env.frontend.override_on[3] = 1'b0;
    env.symbols(16);
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b1, "irq_o low after a clip at -2048");
    check(env.irq_monitor.rises == rises + 2, "irq_o did not rise again for the second clip");
    env.read_expect(REG_IRQ_STATUS, 32'h100, 32'h100, "IRQ_STATUS.CLIP after a clip at -2048");
    env.write(REG_IRQ_STATUS, 32'h7FF);
    env.write(REG_IRQ_ENABLE, '0);
    env.read(REG_IRQ_STATUS, data);
    env.clk_cycles(4);
    check(env.line_vif.irq === 1'b0, "irq_o high with every interrupt disabled");
  endtask

  task automatic random_traffic(abt_env env, int count);
    reg_desc_t        regs [$];
    logic      [31:0] model[$];
    logic      [31:0] data;
    int               i;
    rw_registers(regs);
    foreach (regs[j]) begin
      env.read(regs[j].addr, data);
      model.push_back(data);
    end
    env.apb.back_to_back_percent = 50;
    repeat (count) begin
      i = rand_range(regs.size() - 1);
      case (rand_range(3))
        0: env.read_expect(REG_ID, ID_VALUE, '1, "ID in random traffic");
        1: begin
          data = rand32();
          if (regs[i].addr == REG_MODE) data[11:8] = 4'(rand_range(8, 1));
          write_model(env, regs, model, i, data, 4'(rand32()));
        end
        default: env.read_expect(regs[i].addr, model[i], '1, {regs[i].name, " in random traffic"});
      endcase
    end
    env.apb.back_to_back_percent = 30;
  endtask

  // RESET OF THE CLK_I DOMAIN
  task automatic reset_clk(abt_env env);
    realtime lengths[$];
    realtime rise;
    reg_desc_t regs[$];
    logic [31:0] rdata;
    apb_resp_e resp;
    bit reached;
    watchdog_limit = 2_000_000;
    env.start();
    env.reset_both();
    rw_registers(regs);
    lengths = '{
        0.9,
        env.clk_period,
        3.1 * env.clk_period,
        1.0 * env.pclk_period,
        4.3 * env.pclk_period,
        40.0 * env.pclk_period
    };
    foreach (lengths[i]) begin
      note($sformatf("reset of clk_i for %0.2f ns", lengths[i]));

      // link and registers in use
      env.write(REG_AGC, 32'h0000_0123);
      env.write(REG_DESKEW, 32'h0102_0304);
      env.write(shadow_addr(2, 5), 32'h0000_0ABC);
      env.write(REG_MODE, 32'h0000_0800);
      env.command(CMD_START);
      env.wait_state(ST_AGC, 4 * 64, reached);
      env.symbols(rand_range(200, 20));

      // a write caught by the reset
      fork
        env.raw(1'b1, REG_LIMIT, 32'h00AB_CDEF, 4'hF, rdata, resp, 0);
        begin
          env.wait_bus(1'b0);
          #(real'(rand_range(1000)) / 1000.0 * 2.0 * env.pclk_period);
          pulse_clk_reset(env, lengths[i], rise);
        end
      join
      if (resp == APB_ABORTED) fail("write caught by the clk_i reset did not complete");

      // a long reset also refuses an access that starts inside it
      if (lengths[i] > 10.0 * env.pclk_period) begin
        fork
          begin
            #(2.0 * env.pclk_period);
            env.line_vif.rst_n = 1'b0;
          end
          begin
            #(3.0 * env.pclk_period);
            env.expect_error(1'b1, REG_AGC, 32'h0000_0777);
            env.expect_error(1'b0, REG_ID);
          end
        join
        #(real'(rand_range(1000)) / 1000.0 * env.clk_period);
        env.line_vif.rst_n = 1'b1;
      end
      #(20.0 * env.pclk_period);

      // the same reset with the bus idle, then an access in the first cycle after it
      @(posedge env.apb_vif.pclk);
      #(real'(rand_range(1000)) / 1000.0 * env.pclk_period);
      pulse_clk_reset(env, lengths[i], rise);
      first_access_after_clk_reset(env, rise, i % 2 == 1);

      // every register back to its reset value and the link idle
      foreach (regs[j])
      env.read_expect(regs[j].addr, regs[j].reset, '1, {regs[j].name, " after reset"});
      env.read_expect(shadow_addr(2, 5), '0, '1, "THP shadow after reset");
      env.read_expect(REG_STATUS, '0, 32'h0000_F00F, "STATUS after reset");
      check(env.line_vif.link_state == ST_IDLE, "link not idle after reset");
    end

    // the link starts again after the last reset
    env.write(REG_MODE, 32'h0000_0800);
    env.command(CMD_START);
    env.wait_state(ST_AGC, 4 * 64, reached);
    env.wait_state(ST_ECHO, 72 * 64, reached);
  endtask

  task automatic pulse_clk_reset(abt_env env, realtime length, output realtime rise);
    env.line_vif.rst_n = 1'b0;
    #(length);
    env.line_vif.rst_n = 1'b1;
    rise = $realtime;
  endtask

  // Accesses from the first pclk_i cycle after rst_ni rises, until one is served.
  task automatic first_access_after_clk_reset(abt_env env, realtime rise, bit write_first);
    realtime          bound;
    realtime          setup;
    realtime          first_setup;
    logic      [31:0] rdata;
    apb_resp_e        resp;
    int               tries;
    bound = 8.0 * env.pclk_period + 6.0 * env.clk_period;
    tries = 0;
    do begin
      if (write_first) env.raw(1'b1, REG_AGC, 32'h0000_0456, 4'hF, rdata, resp, 0);
      else env.raw(1'b0, REG_ID, '0, '0, rdata, resp, 0);
      setup = env.apb.last_setup;
      if (tries == 0) first_setup = setup;
      tries++;
      if (resp == APB_ERROR && setup > rise + bound) begin
        fail($sformatf(
             "access %0.1f ns after rst_ni rose still refused, bound %0.1f ns", setup - rise, bound
             ));
      end
      if (resp == APB_ABORTED) break;
    end while (resp != APB_OKAY && tries < 40);
    if (resp != APB_OKAY) fail("no access served after the clk_i reset");
    if (!write_first) begin
      if (rdata !== ID_VALUE) fail($sformatf("ID reads 0x%08h after the clk_i reset", rdata));
    end else begin
      env.read_expect(REG_AGC, 32'h0000_0456, '1, "AGC written after the clk_i reset");
      env.write(REG_AGC, 32'h0000_0340);  // back to the reset value
    end
    check(first_setup - rise <= env.pclk_period,
          "the first access after rst_ni rose did not start in the first pclk_i cycle");
    note($sformatf(
         "served %0d access(es) after rst_ni rose, first setup %0.1f ns after it",
         tries,
         first_setup - rise
         ));
  endtask

  // RELEASE OF RST_NI WITHIN THE CLK_I PERIOD
  // rst_ni rises at points spread over the clk_i period, the last a picosecond before an edge.
  // The first clk_i edge after the release is edge 1, and block 0 and the first TX strobe must
  // come with edge RELEASE_EDGES, with every output at its reset value before it. A release
  // on an edge may count that edge or not.
  localparam int RELEASE_EDGES = 3;
  localparam int RELEASE_WATCH_EDGES = 8;

  task automatic reset_clk_release(abt_env env);
    real fractions[$];
    bit  reached;
    watchdog_limit = 400_000;
    env.start();
    env.reset_both();
    fractions = '{0.0, 0.002, 0.25, 0.5, 0.75, 0.9996};
    foreach (fractions[i]) begin
      repeat (2) begin
        release_at(env, fractions[i], i % 2 == 1);
        #(20.0 * env.pclk_period);
      end
    end

    // the link still trains from the last release
    env.write(REG_MODE, 32'h0000_0800);
    env.command(CMD_START);
    env.wait_state(ST_AGC, 4 * 64, reached);
    check(reached, "no AGC after the last release of rst_ni");
  endtask

  task automatic release_at(abt_env env, real fraction, bit write_first);
    realtime rise;
    int      edges;
    int      block_edge;
    int      strobe_edge;
    int      conv_edge;
    string   where;

    @(posedge env.line_vif.clk);
    #(0.4 * env.clk_period);
    env.line_vif.rst_n = 1'b0;
    env.clk_cycles(3);

    // The release on an edge is made in the time step of that edge, where the flops race it.
    @(posedge env.line_vif.clk);
    if (fraction > 0.0) begin
      #(fraction * env.clk_period);
      edges = 0;
    end else begin
      edges = 1;
    end
    env.line_vif.rst_n = 1'b1;
    rise = $realtime;
    where = $sformatf("release %0.4f of the period after an edge", fraction);

    block_edge  = 0;
    strobe_edge = 0;
    conv_edge   = 0;
    fork
      first_access_after_clk_reset(env, rise, write_first);
      begin
        if (edges == 1) begin
          @(negedge env.line_vif.clk);
          release_outputs(env, edges, block_edge, strobe_edge, conv_edge, where);
        end
        while (edges < RELEASE_WATCH_EDGES) begin
          @(posedge env.line_vif.clk);
          edges++;
          @(negedge env.line_vif.clk);
          release_outputs(env, edges, block_edge, strobe_edge, conv_edge, where);
        end
      end
    join

    if (fraction > 0.0) begin
      check(block_edge == RELEASE_EDGES, $sformatf(
            "%s: block 0 started with edge %0d, not %0d", where, block_edge, RELEASE_EDGES));
      check(strobe_edge == RELEASE_EDGES, $sformatf(
            "%s: first pcs_tx_strobe_o with edge %0d, not %0d", where, strobe_edge, RELEASE_EDGES));
      check(conv_edge == RELEASE_EDGES, $sformatf(
            "%s: first conv_strobe_o with edge %0d, not %0d", where, conv_edge, RELEASE_EDGES));
    end else begin
      check(block_edge inside {RELEASE_EDGES, RELEASE_EDGES + 1}, $sformatf(
            "%s: block 0 started with edge %0d, not %0d or %0d", where, block_edge,
            RELEASE_EDGES, RELEASE_EDGES + 1));
      check(strobe_edge == block_edge, $sformatf(
            "%s: first pcs_tx_strobe_o with edge %0d, block 0 with edge %0d", where, strobe_edge,
            block_edge));
      check(conv_edge == block_edge, $sformatf(
            "%s: first conv_strobe_o with edge %0d, block 0 with edge %0d", where, conv_edge,
            block_edge));
    end
    note($sformatf("%s: block 0, TX and converter strobe with edges %0d, %0d and %0d", where,
                   block_edge, strobe_edge, conv_edge));
  endtask

  // Outputs seen after the given edge. Until block 0 they must hold their reset values.
  task automatic release_outputs(abt_env env, int edge_count, inout int block_edge,
                                 inout int strobe_edge, inout int conv_edge, input string where);
    if (block_edge == 0 && env.line_vif.block_start === 1'b1) block_edge = edge_count;
    if (strobe_edge == 0 && env.line_vif.tx_strobe === 1'b1) strobe_edge = edge_count;
    if (conv_edge == 0 && env.line_vif.conv_strobe === 1'b1) conv_edge = edge_count;
    if (block_edge == 0) begin
      check(env.line_vif.tx_strobe === 1'b0 && env.line_vif.conv_strobe === 1'b0 &&
            env.line_vif.rx_strobe === 1'b0 && env.line_vif.rx_valid === 1'b0, $sformatf(
            "%s: a strobe is high after edge %0d, before block 0", where, edge_count));
      check(env.line_vif.dac_data === '0 && env.line_vif.link_state === ST_IDLE, $sformatf(
            "%s: DAC or link state not at reset after edge %0d", where, edge_count));
    end
  endtask

  // RESET OF THE APB DOMAIN
  task automatic reset_apb(abt_env env);
    realtime          lengths      [$];
    logic      [31:0] rdata;
    logic      [31:0] value;
    apb_resp_e        resp;
    bit               reached;
    bit               link_running;
    watchdog_limit = 2_000_000;
    env.start();
    env.reset_both();
    lengths = '{
        0.4 * env.pclk_period,
        1.0 * env.pclk_period,
        2.5 * env.pclk_period,
        7.0 * env.pclk_period,
        20.0 * env.pclk_period
    };

    // link in training, watched for a return to IDLE
    env.write(REG_AGC, 32'h0000_0321);
    env.write(REG_MODE, 32'h0000_0800);
    env.command(CMD_START);
    env.wait_state(ST_AGC, 4 * 64, reached);
    env.watch_link = 1;

    foreach (lengths[i]) begin
      note($sformatf("reset of pclk_i for %0.2f ns", lengths[i]));
      value = 32'h0010_0000 | 32'(rand_range(16'hFFFF));

      // A write is launched in its setup cycle only once the previous access
      // has retired, so the bus rests for longer than the retirement first.
      #(4.0 * env.pclk_period + 4.0 * env.clk_period);

      // a launched write caught in its access phase still executes once
      fork
        env.raw(1'b1, REG_LIMIT, value, 4'hF, rdata, resp, 0);
        begin
          env.wait_bus(1'b1);
          #(real'(rand_range(800)) / 1000.0 * env.pclk_period);
          env.apb_vif.presetn = 1'b0;
          env.apb.idle_bus();
          #(lengths[i]);
          env.apb_vif.presetn = 1'b1;
        end
      join
      env.raw(1'b0, REG_LIMIT, '0, '0, rdata, resp, 0);
      if (resp != APB_OKAY) fail($sformatf("first read after presetn_i rose: %s", resp.name()));
      else if (rdata !== value) begin
        fail($sformatf(
             "LIMIT reads 0x%08h after the APB reset, the launched write was 0x%08h", rdata, value
             ));
      end

      // bus idle during the reset, then a write in the first cycle after it
      #(real'(rand_range(1000)) / 1000.0 * env.pclk_period);
      env.apb_vif.presetn = 1'b0;
      #(lengths[i]);
      env.apb_vif.presetn = 1'b1;
      env.raw(1'b1, REG_MSE_MARGIN, value, 4'hF, rdata, resp, 0);
      if (resp != APB_OKAY) fail($sformatf("first write after presetn_i rose: %s", resp.name()));
      env.read_expect(REG_MSE_MARGIN, value, '1, "MSE_MARGIN written after the APB reset");
      env.read_expect(REG_AGC, 32'h0000_0321, '1, "AGC kept through the APB reset");
      env.read_expect(REG_MODE, 32'h0000_0800, '1, "MODE kept through the APB reset");
    end
    env.watch_link = 0;
    check(env.line_vif.link_state != ST_IDLE, "link idle after the APB resets");
  endtask

  // RANDOM INITIAL STATE
  task automatic random_init(abt_env env);
    watchdog_limit = 600_000;
    if (!start_outputs_known) begin
      fail(
          "the DUT outputs were unknown before reset, so it did not start from a random two-state value");
    end
    leave_first_reset(env);
  endtask

  // UNKNOWN INITIAL STATE
  // For a four-state run of the netlist, whose flops and macros all start at X.
  task automatic x_init(abt_env env);
    watchdog_limit = 600_000;
    if (start_outputs_known) begin
      fail("the DUT outputs were known before reset, so it did not start from unknown values");
    end
    leave_first_reset(env);
  endtask

  task automatic leave_first_reset(abt_env env);
    string unknown;
    bit reached;
    env.start();
    env.reset_both();
    env.clk_cycles(2);
    unknown = unknown_outputs(env, 1'b1);
    check(unknown == "", {"control outputs unknown after reset:", unknown});
    unknown = unknown_outputs(env, 1'b0);
    if (unknown != "") note({"data outputs unknown after reset:", unknown});
    check(env.line_vif.link_state == ST_IDLE, "link not idle after reset");
    check(env.line_vif.irq === 1'b0, "irq_o high after reset");
    identification(env);
    reset_values(env);
    env.write(REG_MODE, 32'h0000_0800);
    env.command(CMD_START);
    env.wait_state(ST_AGC, 4 * 64, reached);
    env.wait_state(ST_ECHO, 72 * 64, reached);
  endtask

  // Names of the control outputs, or of the data outputs, that hold an X or Z.
  function automatic string unknown_outputs(abt_env env, bit control);
    string names;
    names = "";
    if (control) begin
      if ($isunknown(env.line_vif.link_state)) names = {names, " link_state_o"};
      if ($isunknown(env.line_vif.conv_strobe)) names = {names, " conv_strobe_o"};
      if ($isunknown(env.line_vif.tx_strobe)) names = {names, " pcs_tx_strobe_o"};
      if ($isunknown(env.line_vif.rx_strobe)) names = {names, " pcs_rx_strobe_o"};
      if ($isunknown(env.line_vif.rx_valid)) names = {names, " pcs_rx_valid_o"};
      if ($isunknown(env.line_vif.irq)) names = {names, " irq_o"};
      if ($isunknown(env.line_vif.dac_data)) names = {names, " dac_data_o"};
      if ($isunknown(env.line_vif.phase_code)) names = {names, " phase_code_o"};
      if ($isunknown(env.apb_vif.pready)) names = {names, " pready_o"};
      if ($isunknown(env.apb_vif.pslverr)) names = {names, " pslverr_o"};
    end else begin
      if ($isunknown(env.line_vif.rx_soft)) names = {names, " pcs_rx_soft_o"};
      if ($isunknown(env.line_vif.rx_code)) names = {names, " pcs_rx_code_o"};
      if ($isunknown(env.apb_vif.prdata)) names = {names, " prdata_o"};
    end
    return names;
  endfunction

  // LINK TESTS
  function automatic bit link_preset(string name, output link_config_t cfg);
    real skew[$];
    cfg.channel = "ref100m";
    cfg.rate = "5g";
    cfg.slave = 0;
    cfg.ppm = 0.0;
    cfg.custom_skew = 0;
    foreach (cfg.skew_ns[p]) cfg.skew_ns[p] = 0.0;
    cfg.data_symbols = 20000;
    cfg.check_switch = 0;
    cfg.min_cancel_db = 50.0;
    cfg.partner_train_blocks = 64;
    cfg.compare_model = 1;
    cfg.start_cycles = 0;
    cfg.precode_offset = 0;
    cfg.switch_window = 0;
    cfg.switch_only = 0;
    cfg.data_windows = 2;
    cfg.check_freeze = 0;
    case (name)
      "link_master_5g": ;
      "link_master_5g_long": begin
        cfg.data_symbols = 200_000;
        cfg.data_windows = 16;
        cfg.compare_model = 0;
        cfg.check_freeze = 1;
      end
      "link_master_2g5": cfg.rate = "2g5";
      "link_master_2g5_long": begin
        cfg.rate = "2g5";
        cfg.data_symbols = 120_000;
        cfg.data_windows = 16;
        cfg.compare_model = 0;
        cfg.check_freeze = 1;
      end
      "link_master_5g_short": cfg.channel = "short10m";
      "link_master_5g_short_long": begin
        cfg.channel = "short10m";
        cfg.data_symbols = 120_000;
        cfg.data_windows = 16;
        cfg.compare_model = 0;
        cfg.check_freeze = 1;
      end
      "link_slave_5g_p100": begin
        cfg.slave = 1;
        cfg.ppm   = 100.0;
      end
      "link_slave_5g_m100": begin
        cfg.slave = 1;
        cfg.ppm   = -100.0;
      end
      "link_slave_5g_0ppm": cfg.slave = 1;
      "link_slave_2g5_p100": begin
        cfg.rate  = "2g5";
        cfg.slave = 1;
        cfg.ppm   = 100.0;
      end
      "precode_skew": begin
        cfg.channel = "short10m";
        cfg.min_cancel_db = -999.0;
        cfg.custom_skew = 1;
        cfg.skew_ns = '{50.0, 0.0, 31.0, 12.0};
        cfg.check_switch = 1;
        cfg.data_symbols = 8000;
        cfg.compare_model = 0;
      end
      "precode_phase_2g5", "precode_phase_5g": begin
        if (name == "precode_phase_2g5") begin
          cfg.rate = "2g5";
        end else begin
          cfg.channel = "short10m";
          cfg.custom_skew = 1;
          cfg.skew_ns = '{50.0, 0.0, 31.0, 12.0};
        end
        cfg.min_cancel_db = -999.0;
        cfg.data_symbols = 2048;
        cfg.compare_model = 0;
        cfg.start_cycles = arg_int("start_cycles", 0);
        cfg.precode_offset = arg_int("precode_offset", 0);
        cfg.switch_window = 64;
        cfg.switch_only = 1;
      end
      "deskew_50ns": begin
        cfg.channel = "short10m";
        cfg.min_cancel_db = -999.0;
        cfg.custom_skew = 1;
        cfg.skew_ns = '{0.0, 50.0, 25.0, 40.0};
        cfg.data_symbols = 8000;
        cfg.compare_model = 0;
      end
      default: return 0;
    endcase

    // overrides
    cfg.channel = arg_string("channel", cfg.channel);
    cfg.rate = arg_string("rate", cfg.rate);
    cfg.ppm = arg_real("ppm", cfg.ppm);
    cfg.data_symbols = arg_int("data_symbols", int'(cfg.data_symbols));
    cfg.compare_model = arg_int("model", cfg.compare_model) != 0;
    cfg.partner_train_blocks = arg_int("partner_train_blocks", cfg.partner_train_blocks);
    if (arg_reals("skew", skew) && skew.size() == NUM_PAIRS) begin
      cfg.custom_skew = 1;
      foreach (cfg.skew_ns[p]) cfg.skew_ns[p] = skew[p];
    end
    return 1;
  endfunction

  task automatic link(abt_env env, string name, link_config_t cfg);
    int                  exported       [NUM_PAIRS] [THP_TAPS];
    int                  dfe            [NUM_PAIRS] [THP_TAPS];
    real                 cancel_next    [NUM_PAIRS];
    real                 cancel_data    [NUM_PAIRS];
    real                 cancel_midway  [NUM_PAIRS];
    real                 model_snr      [        $];
    real                 formats_snr    [        $];
    int                  lags           [NUM_PAIRS];
    int                  deskewed       [NUM_PAIRS];
    int                  max_lag;
    longint              block_cycles;
    longint              state_cycles;
    longint              first_precoded;
    longint              ended;
    logic         [31:0] value;
    logic         [31:0] deskew;
    logic         [31:0] gears          [NUM_GEARS];
    logic         [31:0] agc_gain       [NUM_PAIRS];
    logic         [31:0] agc_target;
    logic         [31:0] limit;
    model_state_t        entry;
    longint              snr_lines      [        2];
    real                 frozen         [NUM_PAIRS];
    real                 window_share   [NUM_PAIRS];
    int                  windows;
    real                 model_frozen   [        $];
    bit                  ok;
    bit                  have_entry;
    int                  fd;
    string               dump;
    string               report;
    logic         [ 3:0] swapped;
    logic         [ 3:0] polarity;

    block_cycles   = (cfg.rate == "5g") ? 64 : 128;
    state_cycles   = 4100 * block_cycles;
    watchdog_limit = longint'(arg_int("watchdog", 6_000_000));
    foreach (cancel_next[p]) cancel_next[p] = -999.0;
    foreach (cancel_data[p]) cancel_data[p] = -999.0;
    foreach (cancel_midway[p]) cancel_midway[p] = -999.0;
    foreach (frozen[p]) frozen[p] = 0.0;

    // PLANT AND CLOCKS
    if (!env.use_channel(cfg.channel, cfg.rate)) return;
    if (cfg.slave) begin
      env.frontend.partner_period = 1.0 / (1.0 + cfg.ppm * 1.0e-6);
      env.frontend.partner_phase  = real'(rand_range(999)) / 1000.0;
    end else begin
      env.frontend.partner_phase = arg_real("theta", 0.0);
    end
    if (cfg.custom_skew) begin
      foreach (cfg.skew_ns[p]) begin
        env.plant.extra_delay[p] = (cfg.skew_ns[p] - env.channel.skew_ns[p]) * 1.0e-9 * env.channel.baud;
      end
    end
    env.plant.noise_rms *= arg_real("noise", 1.0);

    // pairs whose wires the cable swaps, and the POLARITY word that software writes for them
    swapped  = 4'(arg_int("swapped", 0));
    polarity = 4'(arg_int("polarity", 0));
    foreach (env.plant.invert[p]) env.plant.invert[p] = swapped[p];
    if (swapped != '0) note($sformatf("cable swaps pairs 0x%h, POLARITY 0x%h", swapped, polarity));
    note($sformatf(
         "%s at %s as %s, partner %0.1f ppm, skew %0.1f %0.1f %0.1f %0.1f ns",
         cfg.channel,
         cfg.rate,
         cfg.slave ? "slave" : "master",
         cfg.slave ? cfg.ppm : 0.0,
         env.channel.skew_ns[0] + env.plant.extra_delay[0] / env.channel.baud * 1.0e9,
         env.channel.skew_ns[1] + env.plant.extra_delay[1] / env.channel.baud * 1.0e9,
         env.channel.skew_ns[2] + env.plant.extra_delay[2] / env.channel.baud * 1.0e9,
         env.channel.skew_ns[3] + env.plant.extra_delay[3] / env.channel.baud * 1.0e9
         ));
    env.start();
    env.reset_both();

    // dump for the model, one line per symbol from the first block out of IDLE
    void'($system({"mkdir -p ", env.out_dir}));
    dump = {env.out_dir, "/link_dump.txt"};
    fd   = $fopen(dump, "w");
    if (fd == 0) fail({"cannot write ", dump});
    else $fwrite(fd, "# state adc0..3 dac0..3 soft0..3 code0..3 cursor0..3\n");
    env.frontend.dump_fd = fd;
    env.frontend.dump_armed = 1;

    // CONFIGURATION
    value = 32'h0000_0800;
    value[0] = (cfg.rate != "5g");
    value[1] = cfg.slave;
    value[2] = arg_int("lms_only", 0) != 0;
    env.write(REG_MODE, value);
    env.write(REG_IRQ_ENABLE, 32'h7FF);
    if (polarity != '0) begin
      env.write(REG_POLARITY, 32'(polarity));
      env.read_expect(REG_POLARITY, 32'(polarity), '1, "POLARITY");
    end
    for (int g = 0; g < NUM_GEARS; g++) begin
      if ($value$plusargs($sformatf("gear%0d=%%h", g), value))
        env.write(REG_GEAR + 16'(4 * g), value);
      env.read(REG_GEAR + 16'(4 * g), gears[g]);
    end
    for (int p = 0; p < NUM_PAIRS; p++) env.channel.post_cursors(p, exported[p]);
    env.write_shadow(exported);
    env.tx_check.taps = exported;

    // TRAINING OF BOTH ENDS
    env.clk_cycles(cfg.start_cycles);
    env.command(CMD_START);
    if (cfg.slave) slave_training(env, cfg, state_cycles, cancel_next, ok);
    else master_training(env, cfg, state_cycles, cancel_next, ok);
    if (!ok) begin
      finish_dump(env, fd);
      return;
    end
    env.wait_state(ST_EQ, state_cycles, ok);
    env.sink.stray_at = env.sink.count + 8;
    if (ok) equalizer_training(env, state_cycles, ok);
    if (!ok) begin
      finish_dump(env, fd);
      return;
    end

    // EXCHANGE
    env.read_dfe(dfe);
    env.partner.taps = dfe;
    env.command(CMD_THP_COMMIT);
    env.read_expect(REG_STATUS, 32'h0000_8000, 32'h0000_8000, "STATUS.THP_ARMED after the commit");

    // A swapped pair that POLARITY leaves out is turned by the polarity check and decides the
    // partner's symbols inverted, so such a run ends here.
    if ((swapped & ~polarity) != '0) begin
      check_inverted(env, swapped & ~polarity);
      finish_dump(env, fd);
      return;
    end

    // frame alignment and deskew
    if (!env.sink.align(256, 2047, lags)) begin
      finish_dump(env, fd);
      return;
    end
    max_lag = 0;
    foreach (lags[p]) if (lags[p] > max_lag) max_lag = lags[p];
    deskew = '0;
    foreach (lags[p]) begin
      if (max_lag - lags[p] > 31)
        fail($sformatf("pair %0d lags %0d symbols behind the last pair", p, max_lag - lags[p]));
      deskew[8*p+:5] = 5'(max_lag - lags[p]);
    end
    note(
        $sformatf(
        "RX lags %0d %0d %0d %0d symbols, DESKEW 0x%08h", lags[0], lags[1], lags[2], lags[3], deskew
        ));
    env.write(REG_DESKEW, deskew);
    env.symbols(512);
    if (!env.sink.align(256, 2047, deskewed)) begin
      finish_dump(env, fd);
      return;
    end
    foreach (deskewed[p]) begin
      if (deskewed[p] != max_lag) begin
        fail($sformatf(
             "pair %0d lags %0d after deskew, the common lag should be %0d", p, deskewed[p], max_lag
             ));
      end
    end

    // precoding of both directions, after an announcement off the strobe that
    // must be ignored (none at 5G, where every cycle has a strobe)
    env.sink.stray_off_at = env.sink.count + 8;
    env.source.switch_at = env.source.count + 64;
    first_precoded = env.partner.count + 1024 + cfg.precode_offset;
    if (first_precoded + max_lag - PRECODE_LEAD < env.sink.count + 64) begin
      first_precoded = env.sink.count + 64 + PRECODE_LEAD - max_lag;
    end
    env.partner.data_from = first_precoded;
    env.sink.common_lag = max_lag;
    env.sink.announce_at = first_precoded + max_lag - PRECODE_LEAD;
    env.sink.switch_at = first_precoded + max_lag;
    env.sink.switch_window = cfg.switch_window;
    env.sink.check_valid_only = !cfg.check_switch;
    env.sink.check_from = cfg.check_switch ? first_precoded + max_lag - 256 : first_precoded + max_lag;
    note($sformatf(
         "partner precodes from its symbol %0d, announced on RX strobe %0d",
         first_precoded,
         env.sink.announce_at
         ));

    env.wait_state(ST_DATA, state_cycles, ok);
    if (!ok) begin
      finish_dump(env, fd);
      return;
    end
    env.frontend.eq_samples = 0;
    foreach (env.frontend.eq_saturated[p]) env.frontend.eq_saturated[p] = 0;
    foreach (env.frontend.eq_beyond_s4[p]) env.frontend.eq_beyond_s4[p] = 0;
    env.frontend.eq_count_on = 1;
    if (cfg.check_freeze) freeze_monitor_start();
    env.read_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.DATA_UP");
    check(env.line_vif.irq === 1'b1 && env.irq_monitor.rises > 0, "irq_o not raised by DATA_UP");
    env.read_expect(REG_STATUS, 32'h0F01_0009, 32'h0F01_000F, "STATUS in DATA");
    have_entry = 0;
    if (cfg.compare_model) capture_state(env, entry, have_entry);
    env.symbols(16 * 64);
    check(env.line_vif.rx_valid === 1'b1, "pcs_rx_valid_o low 16 blocks into DATA");
    for (int p = 0; p < NUM_PAIRS; p++) env.read(REG_PAIR + 16'(16 * p + 12), agc_gain[p]);

    // DATA
    // The windows before the end one are spread evenly over the run, half of
    // them before the SNR window opens, and the lowest of all counts.
    windows = (cfg.data_windows < 2) ? 1 : cfg.data_windows / 2;
    for (int w = 0; w < 2 * windows - 1; w++) begin
      real window_cancel[NUM_PAIRS];
      longint chunk;
      chunk = (w < windows) ? cfg.data_symbols / 2 / windows :
          (cfg.data_symbols - cfg.data_symbols / 2) / windows;
      if (w == windows) begin
        env.sink.snr_on = 1;
        snr_lines[0] = env.frontend.count - env.frontend.dump_start;
      end
      if (w < windows) env.symbols(chunk);
      else begin
        symbols_with_freeze(env, chunk, window_share);
        foreach (frozen[p]) frozen[p] += window_share[p] / real'(windows);
      end
      foreach (window_cancel[p]) window_cancel[p] = -999.0;
      if (env.frontend.save_window(env.frontend.count - 1100, 1024, 1023)) begin
        measure_saved(env, (windows == 1) ? "midway through DATA" :
                      $sformatf("in DATA window %0d of %0d", w + 1, 2 * windows), window_cancel);
      end
      foreach (window_cancel[p]) begin
        if (w == 0 || window_cancel[p] < cancel_midway[p]) cancel_midway[p] = window_cancel[p];
      end
    end
    if (windows == 1) begin
      env.sink.snr_on = 1;
      snr_lines[0] = env.frontend.count - env.frontend.dump_start;
    end
    symbols_with_freeze(env, cfg.data_symbols - cfg.data_symbols / 2
                        - (windows - 1) * ((cfg.data_symbols - cfg.data_symbols / 2) / windows),
                        window_share);
    foreach (frozen[p]) frozen[p] += window_share[p] / real'(windows);
    env.sink.snr_on = 0;
    snr_lines[1] = env.frontend.count - env.frontend.dump_start;
    ended = env.frontend.count;
    env.frontend.eq_count_on = 0;
    if (cfg.check_freeze) check_no_freeze(env);
    if (env.line_vif.link_state != ST_DATA)
      fail($sformatf("link left DATA during the data phase, state %0d", env.line_vif.link_state));
    env.symbols(1100);
    if (env.frontend.save_window(ended, 1024, 1023)) measure_saved(env, "in DATA", cancel_data);
    finish_dump(env, fd);

    // The lowest DATA window counts, against the target and against the end of NEXT.
    foreach (cancel_data[p]) begin
      if (cancel_midway[p] < cancel_data[p]) cancel_data[p] = cancel_midway[p];
    end

    // RESULTS
    foreach (cancel_next[p]) begin
      if (env.sink.checked[p] < cfg.data_symbols) begin
        fail($sformatf(
             "pair %0d: %0d data symbols checked, %0d expected",
             p,
             env.sink.checked[p],
             cfg.data_symbols
             ));
      end
      if (env.sink.lost(p)) begin
        fail($sformatf(
             "pair %0d stopped following the partner: %0d of %0d data symbols wrong in the window that ended %0d strobes after the precode switch",
             p,
             env.sink.worst_errors[p],
             FOLLOW_WINDOW,
             env.sink.worst_end[p]
             ));
      end
      if (env.sink.errors[p] != 0 && cfg.switch_only) begin
        note($sformatf(
             "pair %0d: %0d symbol errors in DATA, %0d of them next to the switch",
             p,
             env.sink.errors[p],
             env.sink.switch_errors[p]
             ));
      end else if (env.sink.errors[p] != 0) begin
        fail($sformatf("pair %0d: %0d symbol errors", p, env.sink.errors[p]));
      end
      if (cfg.switch_window > 0) begin
        if (env.sink.switch_checked[p] != 2 * cfg.switch_window) begin
          fail($sformatf(
               "pair %0d: %0d decisions checked next to the precode switch, %0d expected",
               p,
               env.sink.switch_checked[p],
               2 * cfg.switch_window
               ));
        end
        if (env.sink.switch_errors[p] != 0) begin
          fail($sformatf(
               "pair %0d: %0d wrong decisions within %0d strobes of the precode switch",
               p,
               env.sink.switch_errors[p],
               cfg.switch_window
               ));
        end
      end
      if (cancel_next[p] < cfg.min_cancel_db) begin
        fail($sformatf(
             "pair %0d: cancellation %0.1f dB at the end of NEXT, target %0.1f dB",
             p,
             cancel_next[p],
             cfg.min_cancel_db
             ));
      end
      if (cancel_data[p] < cfg.min_cancel_db) begin
        fail($sformatf(
             "pair %0d: cancellation %0.1f dB in DATA, target %0.1f dB",
             p,
             cancel_data[p],
             cfg.min_cancel_db
             ));
      end
      if (cancel_data[p] < cancel_next[p] - DATA_CANCEL_MARGIN_DB) begin
        fail($sformatf(
             "pair %0d: cancellation %0.1f dB in DATA, %0.1f dB at the end of NEXT, more than %0.1f dB lower",
             p,
             cancel_data[p],
             cancel_next[p],
             DATA_CANCEL_MARGIN_DB
             ));
      end
    end
    if (env.tx_check.mismatches != 0)
      fail($sformatf("%0d TX symbols wrong", env.tx_check.mismatches));

    // The AGC output must stay inside the s5.11 range of the equalizer input in DATA.
    note($sformatf(
         "equalizer input samples at the s5.11 limits in %0d DATA symbols: %0d %0d %0d %0d",
         env.frontend.eq_samples,
         env.frontend.eq_saturated[0],
         env.frontend.eq_saturated[1],
         env.frontend.eq_saturated[2],
         env.frontend.eq_saturated[3]
         ));
    note($sformatf("equalizer input samples at or beyond +-16 in DATA: %0d %0d %0d %0d",
                   env.frontend.eq_beyond_s4[0], env.frontend.eq_beyond_s4[1],
                   env.frontend.eq_beyond_s4[2], env.frontend.eq_beyond_s4[3]));
    if (env.frontend.eq_samples < cfg.data_symbols) begin
      fail($sformatf("%0d equalizer input samples counted in DATA, at least %0d expected",
                     env.frontend.eq_samples, cfg.data_symbols));
    end
    foreach (env.frontend.eq_saturated[p]) begin
      if (env.frontend.eq_saturated[p] != 0) begin
        fail($sformatf("pair %0d: %0d equalizer input samples saturated in DATA", p,
                       env.frontend.eq_saturated[p]));
      end
    end
    foreach (cancel_next[p]) begin
      longint saturated;
      saturated = data_saturated_after(DATA_SATURATION_SETTLE_BLOCKS, p);
      if (saturated != 0) begin
        fail($sformatf("pair %0d: %0d filter bank output slots saturated in DATA", p, saturated));
      end
    end
    if (cfg.check_switch && env.sink.training_errors != 0) begin
      fail($sformatf(
           "%0d PAM2 decisions wrong just before the precode switch", env.sink.training_errors));
    end
    if (env.tx_check.precoded_checked == 0) fail("no precoded TX symbol was checked");

    // model of the same algorithm on the recorded samples
    if (cfg.compare_model && have_entry) begin
      env.read(REG_AGC, agc_target);
      env.read(REG_LIMIT, limit);
      foreach (agc_gain[p]) begin
        if (agc_gain[p][AGC_W-1:0] != AGC_W'(entry.agc[p])) begin
          fail($sformatf(
               "pair %0d: AGC gain 0x%03h in the register, 0x%03h in the snapshot",
               p,
               agc_gain[p][AGC_W-1:0],
               entry.agc[p]
               ));
        end
      end
      write_meta(env, cfg, gears, agc_target[11:0], limit[23:16], dfe, entry, snr_lines,
                 polarity);
      report = env.run_model(dump, {env.out_dir, "/link_meta.json"});
      void'(read_model_columns(report, model_snr, formats_snr));
      if (json_reals(
              report, "model_frozen_fraction", model_frozen
          ) && model_frozen.size() == NUM_PAIRS) begin
        note($sformatf(
             "share of the SNR window frozen by MSE jumps: block %0.2f %0.2f %0.2f %0.2f, model %0.2f %0.2f %0.2f %0.2f",
             frozen[0],
             frozen[1],
             frozen[2],
             frozen[3],
             model_frozen[0],
             model_frozen[1],
             model_frozen[2],
             model_frozen[3]
             ));
      end
    end
    print_results(env, name, cfg, cancel_next, cancel_data, model_snr, formats_snr);
  endtask

  // Best count of the last 256 PAM2 decisions of each pair that equal the partner's symbols, and
  // that equal their negation, over the lags of the alignment. The pairs of inverted must decide
  // every symbol inverted and the others every symbol right.
  task automatic check_inverted(abt_env env, logic [3:0] inverted);
    localparam int Window = 256;
    int     right;
    int     negated;
    int     hits    [2];
    int     code;
    longint sent;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      right   = 0;
      negated = 0;
      for (int l = 0; l <= 2047; l++) begin
        hits = '{0, 0};
        for (int i = 1; i <= Window; i++) begin
          sent = env.sink.count - i - l;
          if (env.partner.kind_of(sent) != PARTNER_TRAIN) continue;
          code = int'(env.sink.code_log[p][(env.sink.count-i)%SYMBOL_LOG]);
          if (code == env.partner.code_of(p, sent)) hits[0]++;
          if (code == 15 - env.partner.code_of(p, sent)) hits[1]++;
        end
        if (hits[0] > right) right = hits[0];
        if (hits[1] > negated) negated = hits[1];
      end
      $display("RESULTS of the polarity check: pair %0d decides %0d of %0d PAM2 symbols right and %0d inverted at its best lags",
               p, right, Window, negated);
      if (inverted[p]) begin
        check(negated >= Window - 2, $sformatf(
              "pair %0d, swapped by the cable and not marked in POLARITY, is not inverted", p));
      end else begin
        check(right >= Window - 2, $sformatf("pair %0d does not decide the partner's symbols", p));
      end
    end
  endtask

  // Master: the partner listens while the block trains its cancellers, then
  // trains its own while the block is silent.
  task automatic master_training(input abt_env env, input link_config_t cfg,
                                 input longint state_cycles, ref real cancel[NUM_PAIRS],
                                 output bit ok);
    env.wait_state(ST_AGC, 8 * 128, ok);
    if (!ok) return;
    own_cancellers(env, state_cycles, ST_SILENT, cancel, ok);
    if (!ok) return;
    env.partner.mode = PARTNER_TRAIN;
    env.symbols(longint'(cfg.partner_train_blocks) * BLOCK_LEN);
    measure_saved(env, "at the end of NEXT", cancel);
    env.command(CMD_PROCEED);
    env.wait_state(ST_TIMING, 8 * 128, ok);
  endtask

  // Frequency term per ppm of offset. It is in 2^-20 code per symbol, and a code is
  // 1/1024 of a clk_i cycle, so at 2.5G a symbol spans 2048 codes.
  function automatic real freq_per_ppm(link_config_t cfg);
    return 1.0e-6 * 1024.0 * (cfg.rate == "5g" ? 1.0 : 2.0) * 1048576.0;
  endfunction

  // A faster partner needs an earlier sample in every symbol, so the code falls.
  function automatic int expected_freq(link_config_t cfg);
    return -int'(cfg.ppm * freq_per_ppm(cfg));
  endfunction

  // EQ ends once both MSE averages of every pair are under the exit threshold.
  // The last values of each pair are reported, so that a timeout names the
  // pair that held it, and every 256 blocks they are noted as a trace.
  task automatic equalizer_training(input abt_env env, input longint state_cycles,
                                    output bit ok);
    logic   [31:0] value;
    logic   [31:0] threshold;
    real           mse_db    [NUM_PAIRS];
    real           lt_db     [NUM_PAIRS];
    longint        limit;
    int            samples;
    env.read(REG_MSE_THRESH, threshold);
    foreach (mse_db[p]) mse_db[p] = 999.0;
    foreach (lt_db[p]) lt_db[p] = 999.0;
    limit   = env.cycles + state_cycles;
    samples = 0;
    while (env.line_vif.link_state == ST_EQ && env.cycles < limit) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        env.read(REG_PAIR + 16'(16 * p), value);
        if (env.line_vif.link_state == ST_EQ) mse_db[p] = db10(real'(value[15:0]) / 65536.0);
        env.read(REG_PAIR + 16'(16 * p + 4), value);
        if (env.line_vif.link_state == ST_EQ) lt_db[p] = db10(real'(value[15:0]) / 65536.0);
      end
      if (samples % 16 == 0) begin
        note($sformatf("EQ block %0d: MSE %0.1f %0.1f %0.1f %0.1f dB, long-term %0.1f %0.1f %0.1f %0.1f dB",
                       16 * samples, mse_db[0], mse_db[1], mse_db[2], mse_db[3], lt_db[0], lt_db[1],
                       lt_db[2], lt_db[3]));
      end
      samples++;
      env.symbols(16 * BLOCK_LEN);
    end
    note($sformatf("MSE last sampled in EQ %0.1f %0.1f %0.1f %0.1f dB, long-term %0.1f %0.1f %0.1f %0.1f dB",
                   mse_db[0], mse_db[1], mse_db[2], mse_db[3], lt_db[0], lt_db[1], lt_db[2],
                   lt_db[3]));
    ok = env.line_vif.link_state == ST_EXCHANGE || env.states_seen[ST_EXCHANGE];
    if (ok) begin
      note("link state ST_EXCHANGE");
      return;
    end
    fail($sformatf(
         "EQ was followed by state %0d, not EXCHANGE; MSE last sampled in EQ %0.1f %0.1f %0.1f %0.1f dB, long-term %0.1f %0.1f %0.1f %0.1f dB, exit threshold %0.1f dB",
         env.line_vif.link_state,
         mse_db[0],
         mse_db[1],
         mse_db[2],
         mse_db[3],
         lt_db[0],
         lt_db[1],
         lt_db[2],
         lt_db[3],
         db10(real'(threshold[15:0]) / 65536.0)
         ));
  endtask

  // Slave: the block listens and locks while the partner trains, then trains
  // its cancellers while the partner is silent.
  task automatic slave_training(input abt_env env, input link_config_t cfg,
                                input longint state_cycles, ref real cancel[NUM_PAIRS],
                                output bit ok);
    logic   [31:0] value;
    logic   [31:0] frequency;
    longint        trained;
    env.wait_state(ST_LISTEN, 8 * 128, ok);
    if (!ok) return;
    env.partner.mode = PARTNER_TRAIN;
    trained = 0;
    value = '0;
    while (trained < state_cycles && !(value[STATUS_FREQ_LOCK] && trained >= cfg.partner_train_blocks * BLOCK_LEN)) begin
      env.symbols(BLOCK_LEN);
      trained += BLOCK_LEN;
      env.status(value);
    end
    env.read(REG_FREQ, frequency);
    if (!value[STATUS_FREQ_LOCK]) begin
      fail($sformatf(
           "no frequency lock after %0d symbols of partner training, FREQ %0d LSB, %0d expected",
           trained,
           $signed(
               frequency
           ),
           expected_freq(cfg)
           ));
      ok = 0;
      return;
    end
    note($sformatf(
         "frequency lock after at most %0d symbols, FREQ %0d LSB, %0d expected, %0.1f ppm off",
         trained,
         $signed(
             frequency
         ),
         expected_freq(cfg),
         -real'($signed(frequency)) / freq_per_ppm(cfg) - cfg.ppm
         ));
    env.read_expect(REG_IRQ_STATUS, 32'h200, 32'h200, "IRQ_STATUS.FREQ_LOCK");

    // the partner falls silent, and its last symbols must pass before echo training
    env.partner.mode = PARTNER_SILENT;
    env.symbols(env.channel.delay[NUM_PAIRS-1] + env.channel.il_taps + 64);
    env.command(CMD_PROCEED);
    env.wait_state(ST_AGC, 8 * 128, ok);
    if (!ok) return;
    own_cancellers(env, state_cycles, ST_TIMING, cancel, ok);
    env.partner.mode = PARTNER_TRAIN;
    if (!ok) return;
    env.symbols(2400);
    measure_saved(env, "at the end of NEXT", cancel);
    timing_training(env, cfg, state_cycles, ok);
  endtask

  // TIMING of a slave ends on frequency lock. The frequency term and the lock
  // bit are sampled every 16 blocks, so that a timeout shows how the loop moved.
  task automatic timing_training(input abt_env env, input link_config_t cfg,
                                 input longint state_cycles, output bit ok);
    logic   [31:0] value;
    real           offset;
    real           lowest;
    real           highest;
    int            samples;
    int            locked;
    longint        limit;
    lowest  = 1.0e9;
    highest = -1.0e9;
    samples = 0;
    locked  = 0;
    limit   = env.cycles + state_cycles;
    while (env.line_vif.link_state == ST_TIMING && env.cycles < limit) begin
      env.read(REG_FREQ, value);
      offset = -real'($signed(value)) / freq_per_ppm(cfg);
      env.status(value);
      if (env.line_vif.link_state == ST_TIMING) begin
        samples++;
        if (offset < lowest) lowest = offset;
        if (offset > highest) highest = offset;
        if (value[STATUS_FREQ_LOCK]) locked++;
      end
      env.symbols(16 * BLOCK_LEN);
    end
    note($sformatf(
         "TIMING: tracked offset %0.1f to %0.1f ppm against %0.1f, locked in %0d of %0d samples",
         lowest,
         highest,
         cfg.ppm,
         locked,
         samples
         ));
    ok = env.line_vif.link_state == ST_EQ || env.states_seen[ST_EQ];
    if (!ok) fail($sformatf("TIMING was followed by state %0d, not EQ", env.line_vif.link_state));
  endtask

  // The DC estimate of every pair, in s11.4 ADC LSB, printed with the point it was read at.
  task automatic read_dc(input abt_env env, input string where, output logic [31:0] dc[NUM_PAIRS]);
    for (int p = 0; p < NUM_PAIRS; p++) env.read(REG_PAIR + 16'(16 * p + 8), dc[p]);
    note($sformatf(
         "DC estimate %s: %0.2f %0.2f %0.2f %0.2f ADC LSB",
         where,
         real'($signed(dc[0])) / 16.0,
         real'($signed(dc[1])) / 16.0,
         real'($signed(dc[2])) / 16.0,
         real'($signed(dc[3])) / 16.0
         ));
  endtask

  // AGC, ECHO and NEXT with the partner silent, and the cancellation at the end of NEXT.
  task automatic own_cancellers(input abt_env env, input longint state_cycles,
                                input seq_state_e after, ref real cancel[NUM_PAIRS], output bit ok);
    longint ended;
    logic   [31:0] dc [NUM_PAIRS];
    env.symbols(400);
    if (!env.tx_check.align()) fail("TX path: DAC codes do not follow the bypassed PCS symbols");
    env.wait_state(ST_ECHO, state_cycles, ok);

    // The plant has no offset, so the DC estimate is its own error. ECHO and NEXT trim the
    // estimate formed in AGC, and after NEXT it must lie within 1/2 LSB of zero. The trim
    // also takes up the mean of the canceller's estimate, -0.19 LSB on the 100 m links.
    read_dc(env, "on entry to ECHO", dc);
    if (ok) env.wait_state(ST_NEXT, state_cycles, ok);
    if (ok) env.wait_leave(ST_NEXT, state_cycles, ok);
    if (!ok) return;
    ended = env.frontend.count;
    if (env.line_vif.link_state != after) begin
      fail($sformatf(
           "NEXT was followed by state %0d, expected %s", env.line_vif.link_state, after.name()));
      ok = 0;
      return;
    end
    note($sformatf("link state %s", after.name()));
    if (after == ST_TIMING) env.partner.mode = PARTNER_TRAIN;

    // the reads take part of the 1100 symbols before the window is saved
    read_dc(env, "after NEXT", dc);
    foreach (dc[p]) begin
      if ($signed(dc[p]) > 8 || $signed(dc[p]) < -8)
        fail($sformatf("pair %0d: DC estimate %0.2f LSB after NEXT, the plant has no offset", p,
                       real'($signed(dc[p])) / 16.0));
    end
    if (env.frontend.count < ended + 1100) env.symbols(ended + 1100 - env.frontend.count);
    ok = env.frontend.save_window(ended - 64, 1024, 1023);
  endtask

  // Cancellation in the saved window, once the partner has been on the line
  // long enough to find the lag of the cancelled stream.
  // Every pair unfrozen and every block end of DATA a healthy capture boundary since DATA
  // began, with the highest block MSE of each pair against its jump level.
  task automatic check_no_freeze(abt_env env);
    freeze_monitor.on = 1'b0;
    $display("RESULTS of the freeze monitor (make test): %0d cycles of DATA, %0d of %0d block ends healthy capture boundaries",
             freeze_monitor.cycles, freeze_monitor.healthy_ends, freeze_monitor.block_ends);
    $display("pair  highest rise of PAIR_MSE over PAIR_MSE_LT  block ends over the capture margin  deviation of the rise");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      real mean;
      mean = freeze_monitor.rise_sum[p] / real'(freeze_monitor.block_ends);
      $display("%4d  %42s  %35d  %21.1f", p, $sformatf("0x%04h", freeze_monitor.rise_max[p]),
               freeze_monitor.rise_over[p],
               $sqrt(freeze_monitor.rise_square_sum[p] / real'(freeze_monitor.block_ends) - mean ** 2));
    end
    $display("pair  frozen cycles  highest block MSE  jump level  long-term MSE  margin dB");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $display("%4d  %13d  %17s  %10s  %13s  %9.2f", p, freeze_monitor.frozen[p],
               $sformatf("0x%04h", freeze_monitor.block_at_max[p]),
               $sformatf("0x%04h", freeze_monitor.level_at_max[p]),
               $sformatf("0x%04h", freeze_monitor.lt_at_max[p]),
               -10.0 * $log10(freeze_monitor.ratio_max[p]));
      check(freeze_monitor.frozen[p] == 0, $sformatf(
            "pair %0d frozen for %0d cycles of undisturbed DATA", p, freeze_monitor.frozen[p]));
    end
    check(freeze_monitor.block_ends > 0 && freeze_monitor.cycles > 0, "no DATA block end seen");
    check(freeze_monitor.healthy_ends == freeze_monitor.block_ends, $sformatf(
          "%0d of %0d block ends of undisturbed DATA not healthy capture boundaries",
          freeze_monitor.block_ends - freeze_monitor.healthy_ends, freeze_monitor.block_ends));
  endtask

  task automatic measure_saved(input abt_env env, input string where, ref real cancel[NUM_PAIRS]);
    int lag;
    lag = env.frontend.find_lag(env.frontend.count - 1100, 1024, 1023);
    if (lag < 0) return;
    env.frontend.cancellation(lag, cancel);
    note($sformatf("cancelled signal follows its ADC sample by %0d symbols", lag));
    note($sformatf(
         "cancellation %s: %0.1f %0.1f %0.1f %0.1f dB",
         where,
         cancel[0],
         cancel[1],
         cancel[2],
         cancel[3]
         ));
  endtask

  task automatic finish_dump(abt_env env, int fd);
    env.frontend.dump_fd = 0;
    if (fd != 0) $fclose(fd);
  endtask

  // Waits the given symbols and samples STATUS.FREEZE about once a block on the way.
  task automatic symbols_with_freeze(input abt_env env, input longint count,
                                     output real share[NUM_PAIRS]);
    logic   [31:0] value;
    longint        target;
    int            polls;
    int            hits   [NUM_PAIRS];
    target = env.frontend.count + count;
    polls  = 0;
    foreach (hits[p]) hits[p] = 0;
    while (env.frontend.count < target) begin
      env.status(value);
      polls++;
      foreach (hits[p]) hits[p] += int'(value[20+p]);
      if (env.frontend.count + BLOCK_LEN < target) env.symbols(BLOCK_LEN);
      else env.symbols(target - env.frontend.count);
    end
    foreach (share[p]) share[p] = real'(hits[p]) / real'(polls);
  endtask

  // SNAPSHOT READ-BACK
  function automatic logic [15:0] snap_word(int row, int word);
    return REG_SNAP + 16'(4 * (8 * row + word));
  endfunction

  function automatic longint dump_line(abt_env env);
    return env.frontend.count - env.frontend.dump_start;
  endfunction

  // Captures a snapshot at the first healthy boundary of DATA and reads back
  // the FFE taps, AGC gains, DC offsets and long-term MSE that it stored. The
  // boundary is found from the header epoch and one EPOCH read that falls
  // inside a single dump block.
  task automatic capture_state(input abt_env env, output model_state_t entry, output bit ok);
    logic   [31:0] value;
    logic   [31:0] low;
    logic   [15:0] epoch_now;
    longint        line_before;
    longint        line_after;
    longint        block_now;
    int            row;
    int            tap;
    bit            done;
    ok = 0;

    // epoch of a known dump block
    while (dump_line(env) % BLOCK_LEN != 8) env.symbols(1);
    line_before = dump_line(env);
    env.read(REG_EPOCH, value);
    line_after = dump_line(env);
    if (line_before / BLOCK_LEN != line_after / BLOCK_LEN) begin
      fail($sformatf("EPOCH read spans dump lines %0d to %0d", line_before, line_after));
      return;
    end
    epoch_now = value[15:0];
    block_now = line_before / BLOCK_LEN;

    // capture, every loop frozen until it is done
    env.write(REG_IRQ_STATUS, 32'h1 << IRQ_CAPTURE_DONE);
    env.command(CMD_CAPTURE);
    done = 0;
    for (int b = 0; b < 256 && !done; b++) begin
      env.symbols(BLOCK_LEN);
      env.read(REG_IRQ_STATUS, value);
      done = value[IRQ_CAPTURE_DONE];
    end
    if (!done) begin
      fail("no CAPTURE_DONE within 256 blocks of the capture command in DATA");
      return;
    end
    entry.done_block = dump_line(env) / BLOCK_LEN;
    env.status(value);
    if (!value[STATUS_SNAP_VALID]) begin
      fail("capture in DATA done without a valid snapshot");
      return;
    end
    env.read(snap_word(SNAP_HEADER_ROW, 0), value);
    entry.block = block_now + longint'($signed(value[31:16] - epoch_now));

    // pair records
    for (int p = 0; p < NUM_PAIRS; p++) begin
      row = 4 * (SNAP_PAIR_RECORD + p);
      env.read(snap_word(row, 6), value);
      if (value[11:6] != 6'(SNAP_PAIR_RECORD + p)) begin
        fail($sformatf("pair record %0d carries id %0d", SNAP_PAIR_RECORD + p, value[11:6]));
        return;
      end
      for (int r = 0; r < 3; r++) begin
        for (int w = 0; w < SNAP_FFE_PER_ROW / 2; w++) begin
          tap = SNAP_FFE_PER_ROW * r + 2 * w;
          if (tap >= FFE_TAPS) break;
          env.read(snap_word(row + r, w), value);
          entry.ffe[p][tap]   = sext(32'(value[15:0]), FFE_COEF_W);
          entry.ffe[p][tap+1] = sext(32'(value[31:16]), FFE_COEF_W);
        end
      end
      env.read(snap_word(row + 3, 0), low);
      env.read(snap_word(row + 3, 1), value);
      entry.agc[p] = int'(low[11:0]);
      entry.dc[p] = sext(32'(low[27:12]), DC_W);
      entry.mse_lt[p] = int'({value[11:0], low[31:28]});
    end
    note($sformatf(
         "capture in DATA from dump block %0d to %0d, long-term MSE %0d %0d %0d %0d",
         entry.block,
         entry.done_block,
         entry.mse_lt[0],
         entry.mse_lt[1],
         entry.mse_lt[2],
         entry.mse_lt[3]
         ));
    ok = 1;
  endtask

  // Model settings: rate, channel, partitions, gears, the first precoded sample
  // of each pair, the taps that the partner precodes with, the block's state
  // at the capture boundary, the dump lines of the SNR window and the POLARITY
  // word that the test wrote and read back. A read here would move the end of
  // the run, and with it the symbol counts, so the word is passed in.
  task automatic write_meta(abt_env env, link_config_t cfg, logic [31:0] gears[NUM_GEARS],
                            logic [11:0] agc_target, logic [7:0] agc_blocks,
                            int dfe[NUM_PAIRS][THP_TAPS], model_state_t entry,
                            longint snr_lines[2], logic [3:0] polarity = '0);
    int    fd;
    string role;
    string loops[5] = '{"echo", "next", "ffe", "dfe", "agc"};
    gear_e gear_of[5] = '{GEAR_ECHO, GEAR_NEXT, GEAR_FFE, GEAR_DFE, GEAR_AGC};
    int    g;
    fd = $fopen({env.out_dir, "/link_meta.json"}, "w");
    if (fd == 0) begin
      fail("cannot write the model settings");
      return;
    end
    $fwrite(fd, "{\n \"rate\": \"%s\",\n \"channel\": \"%s\",\n \"echo_parts\": 8,\n", cfg.rate,
            cfg.channel);
    // A conditional of two literals is a packed value padded with a leading NUL, and
    // one simulator prints that NUL, so the role goes through a string variable.
    if (cfg.slave) role = "slave";
    else role = "master";
    $fwrite(fd, " \"role\": \"%s\",\n \"ffe_main\": %0d,\n", role, abt_rxeq_pkg::FFE_MAIN);
    $fwrite(fd, " \"agc_target\": %0d,\n \"agc_blocks\": %0d,\n", agc_target, agc_blocks);
    $fwrite(fd, " \"rx_polarity\": [%0d, %0d, %0d, %0d],\n", polarity[0], polarity[1], polarity[2],
            polarity[3]);
    $fwrite(fd, " \"gears\": {");
    foreach (loops[i]) begin
      g = int'(gear_of[i]);
      $fwrite(fd, "%s\"%s\": [%0d, %0d, %0d, %0d, %0d]", i == 0 ? "" : ", ", loops[i],
              gears[g][4:0], 16 * gears[g][23:16], gears[g][9:5], 16 * gears[g][31:24],
              gears[g][14:10]);
    end
    $fwrite(fd, "},\n \"dfe_export\": [");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $fwrite(fd, "%s[", p == 0 ? "" : ", ");
      for (int k = 0; k < THP_TAPS; k++) $fwrite(fd, "%s%0d", k == 0 ? "" : ", ", dfe[p][k]);
      $fwrite(fd, "]");
    end
    $fwrite(fd, "],\n \"capture\": {\"block\": %0d, \"done_block\": %0d,", entry.block,
            entry.done_block);
    $fwrite(fd, " \"agc_gain_code\": [%0d, %0d, %0d, %0d],", entry.agc[0], entry.agc[1],
            entry.agc[2], entry.agc[3]);
    $fwrite(fd, " \"dc\": [%0d, %0d, %0d, %0d],", entry.dc[0], entry.dc[1], entry.dc[2],
            entry.dc[3]);
    $fwrite(fd, " \"mse_lt\": [%0d, %0d, %0d, %0d],\n  \"ffe\": [", entry.mse_lt[0],
            entry.mse_lt[1], entry.mse_lt[2], entry.mse_lt[3]);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      $fwrite(fd, "%s[", p == 0 ? "" : ", ");
      for (int k = 0; k < FFE_TAPS; k++) $fwrite(fd, "%s%0d", k == 0 ? "" : ", ", entry.ffe[p][k]);
      $fwrite(fd, "]");
    end
    $fwrite(fd, "]},\n \"snr_lines\": [%0d, %0d],\n", snr_lines[0], snr_lines[1]);
    $fwrite(fd, " \"precode_sample\": [%0d, %0d, %0d, %0d]\n}\n", env.frontend.precode_row[0],
            env.frontend.precode_row[1], env.frontend.precode_row[2], env.frontend.precode_row[3]);
    $fclose(fd);
  endtask

  // MODEL COLUMNS
  // The model reports two slicer SNRs per pair: the double-precision model,
  // which is the requirement's reference, and the same run in the equalizer's
  // formats. On the 100 m reference channel the block is held to the first.
  // Elsewhere it is held to the second as a consistency check of the
  // implementation, and the double-precision figure is only printed.
  function automatic bit checks_double(string channel);
    return channel == REQUIREMENT_CHANNEL;
  endfunction

  function automatic string checked_column(string channel);
    return checks_double(channel) ? "double-precision (requirement)" : "formats (consistency)";
  endfunction

  function automatic bit read_model_columns(string report, ref real double_snr[$],
                                            ref real formats_snr[$]);
    bit ok;
    ok = 1;
    if (!json_reals(report, "model_snr_db", double_snr) || double_snr.size() != NUM_PAIRS) begin
      fail("model report has no model_snr_db");
      ok = 0;
    end
    if (!json_reals(
            report, "model_formats_snr_db", formats_snr
        ) || formats_snr.size() != NUM_PAIRS) begin
      fail("model report has no model_formats_snr_db");
      ok = 0;
    end
    if (!ok) begin
      double_snr.delete();
      formats_snr.delete();
    end
    return ok;
  endfunction

  function automatic real checked_model(string channel, real double_snr, real formats_snr);
    return checks_double(channel) ? double_snr : formats_snr;
  endfunction

  // Fails the pair if the block is more than the tolerance from the checked column.
  function automatic void check_model_pair(string channel, string where, int pair, real rtl,
                                           real double_snr, real formats_snr);
    real reference;
    reference = checked_model(channel, double_snr, formats_snr);
    if (rtl < reference - MODEL_SNR_TOLERANCE_DB || rtl > reference + MODEL_SNR_TOLERANCE_DB) begin
      fail($sformatf(
           "pair %0d: slicer SNR %0.2f dB%s, %s model %0.2f dB, more than %0.1f dB apart",
           pair,
           rtl,
           where,
           checked_column(channel),
           reference,
           MODEL_SNR_TOLERANCE_DB
           ));
    end
  endfunction

  task automatic print_results(abt_env env, string name, link_config_t cfg,
                               real cancel_next[NUM_PAIRS], real cancel_data[NUM_PAIRS],
                               real double_snr[$], real formats_snr[$]);
    real rtl;
    $display("RESULTS of %s (make test), %s at %s as %s, model check on the %s column", name,
             cfg.channel, cfg.rate, cfg.slave ? "slave" : "master", checked_column(cfg.channel));
    $display(
        "pair  cancel NEXT dB  cancel DATA dB  slicer SNR dB  model double dB  model formats dB  difference dB  symbols  errors");
    for (int p = 0; p < NUM_PAIRS; p++) begin
      rtl = env.sink.snr_db(p);
      if (double_snr.size() == NUM_PAIRS && formats_snr.size() == NUM_PAIRS) begin
        $display("%4d  %14.2f  %14.2f  %13.2f  %15.2f  %16.2f  %13.2f  %7d  %6d", p,
                 cancel_next[p], cancel_data[p], rtl, double_snr[p], formats_snr[p],
                 rtl - checked_model(cfg.channel, double_snr[p], formats_snr[p]),
                 env.sink.checked[p], env.sink.errors[p]);
        check_model_pair(cfg.channel, "", p, rtl, double_snr[p], formats_snr[p]);
      end else begin
        $display("%4d  %14.2f  %14.2f  %13.2f  %15s  %16s  %13s  %7d  %6d", p, cancel_next[p],
                 cancel_data[p], rtl, "-", "-", "-", env.sink.checked[p], env.sink.errors[p]);
      end
    end
    $display("TX symbols checked: %0d bypassed, %0d precoded, %0d silent, %0d wrong",
             env.tx_check.plain_checked, env.tx_check.precoded_checked,
             env.tx_check.silent_checked, env.tx_check.mismatches);
    if (cfg.switch_window > 0) begin
      $display("Precode switch, start %0d cycles late, %0d strobes on each side: wrong %0d %0d %0d %0d",
               cfg.start_cycles, cfg.switch_window, env.sink.switch_errors[0],
               env.sink.switch_errors[1], env.sink.switch_errors[2], env.sink.switch_errors[3]);
    end
  endtask

endpackage

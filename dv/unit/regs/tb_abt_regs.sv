// Testbench of the register block and its clock crossing.
module tb_abt_regs;
  timeunit 1ns; timeprecision 1ps;

  import abt_pkg::*;

  // RUN LENGTH
  int unsigned num_epochs = 6;
  int unsigned accesses_per_epoch = 160;
  localparam int MaxErrors = 20;
  localparam realtime Watchdog = 20ms;
  localparam int AccessTimeoutCycles = 4000;
  localparam int SnapMaxDelay = 6;  // clk_i cycles before the store answers

  // REGISTER MAP
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrMode = 16'h0010;
  localparam logic [15:0] AddrCmd = 16'h0014;
  localparam logic [15:0] AddrCapture = 16'h0018;
  localparam logic [15:0] AddrLimit = 16'h0020;
  localparam logic [15:0] AddrMseThresh = 16'h0024;
  localparam logic [15:0] AddrMseMargin = 16'h0028;
  localparam logic [15:0] AddrRestore = 16'h002C;
  localparam logic [15:0] AddrFreeze = 16'h0030;
  localparam logic [15:0] AddrAgc = 16'h0034;
  localparam logic [15:0] AddrTiming = 16'h0038;
  localparam logic [15:0] AddrDeskew = 16'h003C;
  localparam logic [15:0] AddrPolarity = 16'h001C;
  localparam logic [15:0] AddrGear = 16'h0040;
  localparam logic [15:0] AddrStatus = 16'h0080;
  localparam logic [15:0] AddrEpoch = 16'h0084;
  localparam logic [15:0] AddrFreq = 16'h0088;
  localparam logic [15:0] AddrPhase = 16'h008C;
  localparam logic [15:0] AddrIrqStatus = 16'h0090;
  localparam logic [15:0] AddrIrqEnable = 16'h0094;
  localparam logic [15:0] AddrIrqRaw = 16'h0098;
  localparam logic [15:0] AddrPair = 16'h00C0;
  localparam logic [15:0] AddrThp = 16'h0400;
  localparam logic [15:0] AddrDfe = 16'h0600;
  localparam logic [15:0] AddrSnap = 16'h2000;
  localparam int NumRw = 19;

  typedef struct packed {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  localparam rw_reg_t RwRegs[NumRw] = '{
      '{AddrMode, 32'h0000_0800, 32'h0000_0F07},
      '{AddrCapture, 32'h0001_1000, 32'h0001_FFFF},
      '{AddrLimit, 32'h0040_1000, 32'h00FF_FFFF},
      '{AddrMseThresh, 32'hB100_0A00, 32'hFFFF_FFFF},
      '{AddrMseMargin, 32'h0280_0400, 32'hFFFF_FFFF},
      '{AddrRestore, 32'h0000_0080, 32'h0000_FFFF},
      '{AddrFreeze, 32'h0100_0008, 32'hFFFF_00FF},
      '{AddrAgc, 32'h0000_0340, 32'h0000_0FFF},
      '{AddrTiming, 32'h0400_6000, 32'hFFFF_FFFF},
      '{AddrDeskew, 32'h0000_0000, 32'h1F1F_1F1F},
      '{AddrGear + 0, 32'h0818_48E6, 32'hFFFF_7FFF},
      '{AddrGear + 4, 32'h2020_4906, 32'hFFFF_7FFF},
      '{AddrGear + 8, 32'h2814_398B, 32'hFFFF_7FFF},
      '{AddrGear + 12, 32'h2814_358B, 32'hFFFF_7FFF},
      '{AddrGear + 16, 32'h0810_316A, 32'hFFFF_7FFF},
      '{AddrGear + 20, 32'h0810_6B16, 32'hFFFF_7FFF},
      '{AddrGear + 24, 32'h0202_2906, 32'hFFFF_7FFF},
      '{AddrPolarity, 32'h0000_0000, 32'h0000_000F},
      '{AddrIrqEnable, 32'h0000_0000, 32'h0000_07FF}
  };

  typedef enum {
    K_NONE,
    K_RW,
    K_ID,
    K_VERSION,
    K_CMD,
    K_STATUS,
    K_EPOCH,
    K_FREQ,
    K_PHASE,
    K_IRQ_STATUS,
    K_IRQ_RAW,
    K_PAIR,
    K_THP,
    K_DFE,
    K_SNAP
  } kind_e;

  typedef struct {
    logic [15:0] addr;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } access_t;

  typedef enum {
    PH_SETUP,
    PH_REQ,
    PH_ACK,
    PH_RTZ,
    PH_RESP,
    PH_IDLE
  } phase_e;
  localparam int NumPhases = 6;

  // CLOCKS AND RESETS
  logic pclk = 1'b0;
  logic clk = 1'b0;
  logic presetn = 1'b0;
  logic rst_n = 1'b0;
  realtime tp = 10.0;
  realtime tc = 2.5;

  // One stream for each process that draws, so the order in which a simulator wakes them
  // changes no draw
  abt_rand_pkg::abt_rand pclk_draws = new("pclk_phase");
  abt_rand_pkg::abt_rand clk_draws = new("clk_phase");
  abt_rand_pkg::abt_rand snap_draws = new("snap_store");
  abt_rand_pkg::abt_rand apb_draws = new("apb");
  abt_rand_pkg::abt_rand test_draws = new("test");

  initial begin
    #(pclk_draws.range(999) * 0.01);
    forever #(tp / 2) pclk = !pclk;
  end

  initial begin
    #(clk_draws.range(999) * 0.003);
    forever #(tc / 2) clk = !clk;
  end

  // DUT
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  cmd_t cmd;
  logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] thp_shadow;
  status_t status = '0;
  logic [NUM_IRQ-1:0] irq_event = '0;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse = '0;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt = '0;
  logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps = '0;
  logic [NUM_PAIRS-1:0][DC_W-1:0] dc_offset = '0;
  logic snap_req;
  logic snap_we;
  logic [SNAP_ADDR_W-1:0] snap_addr;
  logic [APB_DATA_W-1:0] snap_wdata;
  logic snap_ack = 1'b0;
  logic [APB_DATA_W-1:0] snap_rdata = '0;
  logic snap_err = 1'b0;

  abt_regs dut (
      .pclk_i      (pclk),
      .presetn_i   (presetn),
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .cfg_o       (cfg),
      .cmd_o       (cmd),
      .thp_shadow_o(thp_shadow),
      .status_i    (status),
      .irq_event_i (irq_event),
      .mse_i       (mse),
      .mse_lt_i    (mse_lt),
      .dfe_taps_i  (dfe_taps),
      .dc_offset_i (dc_offset),
      .snap_req_o  (snap_req),
      .snap_we_o   (snap_we),
      .snap_addr_o (snap_addr),
      .snap_wdata_o(snap_wdata),
      .snap_ack_i  (snap_ack),
      .snap_rdata_i(snap_rdata),
      .snap_err_i  (snap_err)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at %0t: %s", $realtime, message);
  endfunction

  // MODEL STATE
  logic [31:0] rw_value[NumRw];
  logic [13:0] thp_model[4][24];
  logic [10:0] irq_status_model = '0;
  logic [31:0] store[int];  // contents of the snapshot store stand-in
  bit snap_busy_mode = 1'b0;
  int cmd_expected[6];
  int cmd_seen[6];
  int core_resets = 0;
  int apb_resets = 0;
  realtime core_assert_time = 0;
  realtime core_release_time = 0;
  realtime last_done_time = 0;
  int phase_hits[2][NumPhases];
  int access_count = 0;
  int error_responses = 0;
  int flag_refusals = 0;

  function automatic logic [31:0] store_initial(int word);
    return 32'h5A5A_0000 ^ (32'(word) * 32'h9E37_79B1);
  endfunction

  function automatic logic [31:0] store_read(int word);
    return store.exists(word) ? store[word] : store_initial(word);
  endfunction

  function automatic void model_core_reset();
    for (int i = 0; i < NumRw; i++) begin
      rw_value[i] = RwRegs[i].reset;
    end
    foreach (thp_model[p, k]) thp_model[p][k] = '0;
    irq_status_model = '0;
  endfunction

  function automatic logic [31:0] lane_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] sext(logic [31:0] value, int width);
    logic [31:0] mask = (32'd1 << width) - 1;
    value = value & mask;
    return value[width-1] ? (value | ~mask) : value;
  endfunction

  // DECODE
  function automatic kind_e decode(logic [15:0] addr, output int index, output int sub);
    logic [15:0] a = {addr[15:2], 2'b00};
    index = 0;
    sub   = 0;
    for (int i = 0; i < NumRw; i++) begin
      if (RwRegs[i].addr == a) begin
        index = i;
        return K_RW;
      end
    end
    if (a >= AddrThp && a < AddrThp + 16'h0200 && a[6:2] < 24) begin
      index = a[8:7];
      sub   = a[6:2];
      return K_THP;
    end
    if (a >= AddrDfe && a < AddrDfe + 16'h0200 && a[6:2] < 24) begin
      index = a[8:7];
      sub   = a[6:2];
      return K_DFE;
    end
    if (a >= AddrSnap && a < AddrSnap + 16'h2000) begin
      index = (a - AddrSnap) >> 2;
      return K_SNAP;
    end
    if (a >= AddrPair && a < AddrPair + 16'h0040) begin
      index = (a - AddrPair) >> 4;
      sub   = a[3:2];
      return K_PAIR;
    end
    case (a)
      AddrId:        return K_ID;
      AddrVersion:   return K_VERSION;
      AddrCmd:       return K_CMD;
      AddrStatus:    return K_STATUS;
      AddrEpoch:     return K_EPOCH;
      AddrFreq:      return K_FREQ;
      AddrPhase:     return K_PHASE;
      AddrIrqStatus: return K_IRQ_STATUS;
      AddrIrqRaw:    return K_IRQ_RAW;
      default:       return K_NONE;
    endcase
  endfunction

  // EXPECTED RESPONSE
  function automatic logic [31:0] status_word();
    return {
      4'd0,
      status.modulo_active,
      status.freeze,
      2'd0,
      status.freq_lock,
      status.thp_precoding,
      status.thp_armed,
      status.snap_busy,
      status.snap_valid,
      status.link_up,
      status.echo_parts,
      2'd0,
      status.role,
      status.rate,
      status.state
    };
  endfunction

  function automatic void predict(access_t a, output bit err, output logic [31:0] rdata);
    int index, sub;
    kind_e kind;
    logic [31:0] merged;
    kind  = decode(a.addr, index, sub);
    err   = 1'b0;
    rdata = '0;
    if (a.write) begin
      case (kind)
        K_RW: begin
          merged = (rw_value[index] & ~lane_mask(a.strb)) | (a.wdata & lane_mask(a.strb));
          if (RwRegs[index].addr == AddrMode && (merged[11:8] == 0 || merged[11:8] > 8)) begin
            err = 1'b1;
          end
        end
        K_CMD, K_IRQ_STATUS: ;
        K_THP: err = status.thp_armed;
        K_SNAP: err = a.strb != 4'hF || snap_busy_mode;
        default: err = 1'b1;
      endcase
      return;
    end
    case (kind)
      K_RW: rdata = rw_value[index];
      K_ID: rdata = 32'h4142_5445;
      K_VERSION: rdata = 32'h0001_0000;
      K_CMD: rdata = '0;
      K_STATUS: rdata = status_word();
      K_EPOCH: rdata = {status.thp_swap_epoch, status.epoch};
      K_FREQ: rdata = sext(32'(status.freq), 20);
      K_PHASE: rdata = 32'(status.phase);
      K_IRQ_STATUS: rdata = 32'(irq_status_model);
      K_IRQ_RAW: rdata = 32'(irq_event);
      K_PAIR: begin
        case (sub)
          0: rdata = 32'(mse[index]);
          1: rdata = 32'(mse_lt[index]);
          2: rdata = sext(32'(dc_offset[index]), 16);
          default: rdata = 32'(status.agc_gain[index]);
        endcase
      end
      K_THP: rdata = sext(32'(thp_model[index][sub]), 14);
      K_DFE: rdata = sext(32'(dfe_taps[index][sub]), 14);
      K_SNAP: begin
        err   = snap_busy_mode;
        rdata = snap_busy_mode ? '0 : store_read(index);
      end
      default: err = 1'b1;
    endcase
  endfunction

  // Applies a write that completed without error.
  function automatic void commit(access_t a);
    int index, sub;
    kind_e kind;
    logic [31:0] bits;
    kind = decode(a.addr, index, sub);
    bits = a.wdata & lane_mask(a.strb);
    if (!a.write) return;
    case (kind)
      K_RW: rw_value[index] = ((rw_value[index] & ~lane_mask(a.strb)) | bits) & RwRegs[index].mask;
      K_CMD: begin
        for (int b = 0; b < 6; b++) begin
          if (bits[b]) cmd_expected[b]++;
        end
      end
      K_IRQ_STATUS: irq_status_model &= ~bits[10:0];
      K_THP: begin
        if (a.strb[0]) thp_model[index][sub][7:0] = a.wdata[7:0];
        if (a.strb[1]) thp_model[index][sub][13:8] = a.wdata[13:8];
      end
      default: ;
    endcase
  endfunction

  // APB MASTER
  // Bus signals change a few picoseconds after the edge with blocking assignments. With
  // nonblocking ones, Verilator lost the select of an access that started in the step where
  // the previous one ended.
  localparam realtime Skew = 0.005;

  // The master is reset together with the APB domain.
  task automatic bus_reset();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  realtime last_pclk_edge = 0;

  always @(posedge pclk) last_pclk_edge = $realtime;

  // An access called in the middle of a cycle, as after a reset or a wait on clk_i, starts
  // after the next edge, so that the bus never changes in the step of an edge. It ends on the
  // edge where pready is sampled high.
  task automatic apb_access(input access_t a, output bit done, output bit err,
                            output logic [31:0] rdata, output realtime start_time);
    int cycles = 0;
    int resets = apb_resets;
    done  = 1'b0;
    err   = 1'b0;
    rdata = '0;
    #0;  // lets last_pclk_edge take an edge of this very step
    if ($realtime - last_pclk_edge > 2 * Skew) @(posedge pclk or negedge presetn);
    #(Skew);
    start_time = $realtime;
    if (!presetn || apb_resets != resets) return;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = a.addr | 16'(apb_draws.range(3));
    pwrite  = a.write;
    pwdata  = a.wdata;
    pstrb   = a.write ? a.strb : 4'h0;
    pprot   = 3'(apb_draws.next32());
    forever begin
      @(posedge pclk or negedge presetn);
      if (presetn && penable && pready) begin
        done  = 1'b1;
        err   = pslverr;
        rdata = prdata;
        break;
      end

      // A reset that falls on the edge itself is only seen a moment later.
      #(Skew);
      if (!presetn || apb_resets != resets) begin
        bus_reset();
        return;
      end
      penable = 1'b1;
      if (++cycles > AccessTimeoutCycles) begin
        fail($sformatf("access to %h never completed", a.addr));
        break;
      end
    end
    access_count++;
    last_done_time = $realtime;
    #(Skew);
    bus_reset();
  endtask

  // CLK_I SIDE STIMULUS
  task automatic fire_events(logic [10:0] events);
    @(negedge clk);
    irq_event = events;
    @(negedge clk);
    irq_event = '0;
    irq_status_model |= events;
  endtask

  task automatic randomize_inputs();
    @(negedge clk);
    status.state          = seq_state_e'(test_draws.range(10));
    status.epoch          = 16'(test_draws.next32());
    status.rate           = rate_e'(test_draws.range(1));
    status.role           = role_e'(test_draws.range(1));
    status.echo_parts     = 4'(test_draws.next32());
    status.link_up        = 1'(test_draws.next32());
    status.snap_valid     = 1'(test_draws.next32());
    status.snap_busy      = 1'(test_draws.next32());
    status.thp_precoding  = 1'(test_draws.next32());
    status.thp_swap_epoch = 16'(test_draws.next32());
    status.freq_lock      = 1'(test_draws.next32());
    status.freq           = FREQ_W'(test_draws.next32());
    status.phase          = PHASE_W'(test_draws.next32());
    status.freeze         = 4'(test_draws.next32());
    status.modulo_active  = 4'(test_draws.next32());
    for (int p = 0; p < NUM_PAIRS; p++) begin
      status.agc_gain[p] = AGC_W'(test_draws.next32());
      mse[p]             = MSE_W'(test_draws.next32());
      mse_lt[p]          = MSE_W'(test_draws.next32());
      dc_offset[p]       = DC_W'(test_draws.next32());
      for (int k = 0; k < DFE_TAPS; k++) begin
        dfe_taps[p][k] = THP_COEF_W'(test_draws.next32());
      end
    end
  endtask

  // SNAPSHOT STORE STAND-IN
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && snap_req && !snap_ack) begin
        automatic int delay = snap_draws.range(SnapMaxDelay);
        automatic bit aborted = 1'b0;
        for (int i = 0; i < delay; i++) begin
          @(posedge clk);
          if (!rst_n || !snap_req) aborted = 1'b1;
        end
        if (!aborted && rst_n && snap_req) begin
          snap_err   <= snap_busy_mode;
          snap_rdata <= snap_busy_mode ? 32'hDEAD_BEEF : store_read(int'(snap_addr));
          if (snap_we && !snap_busy_mode) store[int'(snap_addr)] = snap_wdata;
          snap_ack <= 1'b1;
          @(posedge clk);
          snap_ack   <= 1'b0;
          snap_err   <= 1'b0;
          snap_rdata <= '0;
        end
      end
    end
  end

  // MONITORS
  // Index b is the bit of CMD in the register map.
  logic [5:0] cmd_bits;
  assign cmd_bits = {cmd.thp_commit, cmd.capture, cmd.retrain, cmd.stop, cmd.proceed, cmd.start};

  // A run from a random start state holds rst_ni low from time zero without an edge, so the
  // outputs are checked from the second edge of a reset on.
  logic rst_n_q = 1'b1;

  always @(posedge clk) begin
    for (int b = 0; b < 6; b++) begin
      if (rst_n && cmd_bits[b]) cmd_seen[b]++;
    end
    if (!rst_n && !rst_n_q && (snap_req || cmd != '0)) begin
      fail("clk_i outputs active during reset");
    end
    rst_n_q <= rst_n;
  end

  logic presetn_q = 1'b1;

  always @(posedge pclk) begin
    if (!presetn && !presetn_q && pready) fail("pready_o high during the APB reset");
    presetn_q <= presetn;
  end

  // Checks the outputs against the model once the block is quiet.
  task automatic check_quiet(string where);
    logic [31:0] image;
    repeat (3) @(posedge clk);
    for (int b = 0; b < 6; b++) begin
      if (cmd_seen[b] != cmd_expected[b]) begin
        fail($sformatf(
             "%s: command bit %0d pulsed %0d times, expected %0d",
             where,
             b,
             cmd_seen[b],
             cmd_expected[b]
             ));
        cmd_seen[b] = cmd_expected[b];
      end
    end
    if (irq !== |(irq_status_model & rw_value[NumRw-1][10:0])) begin
      fail($sformatf(
           "%s: irq_o %b with status %h and enable %h",
           where,
           irq,
           irq_status_model,
           rw_value[NumRw-1][10:0]
           ));
    end
    if ({cfg.echo_parts, 5'd0, cfg.lms_only, cfg.role, cfg.rate} !== rw_value[0][11:0])
      fail({where, ": cfg mode"});
    if ({cfg.capture_auto, cfg.capture_period} !== rw_value[1][16:0])
      fail({where, ": cfg capture"});
    if ({cfg.agc_blocks, cfg.limit_blocks} !== rw_value[2][23:0]) fail({where, ": cfg limit"});
    if ({cfg.mse_jump_ratio, cfg.mse_jump_floor[15:4], cfg.mse_eq_threshold} !== rw_value[3] ||
        cfg.mse_jump_floor[3:0] !== 4'd0)
      fail({where, ": cfg thresholds"});
    if ({cfg.restore_margin, cfg.capture_margin} !== rw_value[4]) fail({where, ": cfg margins"});
    if (cfg.restore_window !== rw_value[5][15:0]) fail({where, ": cfg restore window"});
    if ({cfg.freeze_limit, cfg.hold_blocks} !== {rw_value[6][31:16], rw_value[6][7:0]}) begin
      fail({where, ": cfg freeze"});
    end
    if (cfg.agc_target !== rw_value[7][11:0]) fail({where, ": cfg agc target"});
    if ({cfg.lock_threshold, cfg.phase_code} !== {rw_value[8][31:16], rw_value[8][9:0]}) begin
      fail({where, ": cfg timing"});
    end
    for (int p = 0; p < 4; p++) begin
      if (cfg.deskew_delay[p] !== rw_value[9][8*p+:5]) fail({where, ": cfg deskew"});
    end
    for (int g = 0; g < 7; g++) begin
      image = {
        cfg.gear[g].dur1,
        cfg.gear[g].dur0,
        1'b0,
        cfg.gear[g].shift_track,
        cfg.gear[g].shift1,
        cfg.gear[g].shift0
      };
      if (image !== rw_value[10+g]) fail($sformatf("%s: cfg gear %0d", where, g));
    end
    if (cfg.rx_invert !== rw_value[17][3:0]) fail({where, ": cfg polarity"});
    foreach (thp_model[p, k]) begin
      if (thp_shadow[p][k] !== thp_model[p][k]) begin
        fail($sformatf("%s: THP shadow pair %0d tap %0d", where, p, k));
      end
    end
  endtask

  // ACCESS WITH CHECKS
  task automatic checked_access(access_t a);
    bit exp_err, done, err;
    logic [31:0] exp_rdata, rdata;
    realtime start_time, bound;
    int index, sub;
    kind_e kind;
    kind = decode(a.addr, index, sub);
    predict(a, exp_err, exp_rdata);
    bound = (last_done_time + 3 * tp + 3 * tc > $realtime ? last_done_time + 3 * tp + 3 * tc
             : $realtime) + 6 * tp + 4 * tc;
    if (kind == K_SNAP) bound += (SnapMaxDelay + 2) * tc;
    apb_access(a, done, err, rdata, start_time);
    if (!done) begin
      fail($sformatf("access to %h aborted without a reset", a.addr));
      return;
    end
    if ($realtime > bound) begin
      fail($sformatf(
           "access to %h took %0.3f ns (Tp %0.3f, Tc %0.3f)", a.addr, $realtime - start_time, tp, tc
           ));
    end
    if (err != exp_err) begin
      fail($sformatf(
           "%s %h: pslverr %b, expected %b", a.write ? "write" : "read", a.addr, err, exp_err));
    end else if (!a.write && rdata !== exp_rdata) begin
      fail($sformatf("read %h: %h, expected %h", a.addr, rdata, exp_rdata));
    end else if (err && rdata !== '0) begin
      fail($sformatf("%h: error response with read data %h", a.addr, rdata));
    end
    if (err) error_responses++;
    if (!err) commit(a);
  endtask

  // STIMULUS
  // base + first_stride * [0, first_high] + second_stride * [second_low, second_high], drawn in
  // that order, since a simulator may take the operands of one expression in either order
  function automatic logic [15:0] grid_address(logic [15:0] base, int first_stride,
                                               int first_high, int second_stride, int second_low,
                                               int second_high);
    int first;
    int second;
    first  = test_draws.range(first_high);
    second = test_draws.range(second_high, second_low);
    return base + 16'(first_stride * first + second_stride * second);
  endfunction

  function automatic logic [15:0] random_address();
    int pick = test_draws.range(99);
    if (pick < 30) return RwRegs[test_draws.range(NumRw-1)].addr;
    if (pick < 38) return grid_address(AddrThp, 128, 3, 4, 0, 23);
    if (pick < 43) return grid_address(AddrDfe, 128, 3, 4, 0, 23);
    if (pick < 53) return grid_address(AddrSnap, 4, 15, 64, 0, 127);
    if (pick < 60) return AddrPair + 16'(4 * test_draws.range(15));
    if (pick < 72) begin
      case (test_draws.range(9))
        0: return AddrId;
        1: return AddrVersion;
        2: return AddrCmd;
        3: return AddrStatus;
        4: return AddrEpoch;
        5: return AddrFreq;
        6: return AddrPhase;
        7: return AddrIrqStatus;
        8: return AddrIrqRaw;
        default: return AddrIrqEnable;
      endcase
    end
    case (test_draws.range(7))
      0: return 16'h0008;
      1: return 16'h000C;
      2: return 16'h005C + 16'(4 * test_draws.range(8));
      3: return 16'h009C + 16'(4 * test_draws.range(8));
      4: return 16'h0100 + 16'(4 * test_draws.range(191));
      5: return grid_address(AddrThp, 128, 7, 4, 24, 31);
      6: return 16'h0800 + 16'(4 * test_draws.range(6143));
      default: return 16'h4000 + 16'(4 * test_draws.range(12287));
    endcase
  endfunction

  function automatic access_t random_access();
    access_t a;
    a.addr  = random_address();
    a.write = test_draws.range(1);
    a.wdata = test_draws.next32();
    a.strb  = (test_draws.range(3) == 0) ? 4'(test_draws.next32()) : 4'hF;
    if (a.addr == AddrMode && test_draws.range(3) != 0) begin
      a.wdata[11:8] = 4'(test_draws.range(8, 1));
    end
    if (a.addr == AddrCmd && test_draws.range(1) == 0) a.wdata = 32'(1 << test_draws.range(5));
    return a;
  endfunction

  // Random traffic with waits, back-to-back runs and changes of the inputs between accesses.
  task automatic random_traffic(int count);
    for (int n = 0; n < count; n++) begin
      case (test_draws.range(19))
        0: randomize_inputs();
        1: fire_events(11'(test_draws.next32()));
        2: begin
          @(negedge clk);
          status.thp_armed = !status.thp_armed;
        end
        3: snap_busy_mode = test_draws.range(3) == 0;
        4: begin
          logic [10:0] level = 11'(test_draws.next32());
          access_t a = '{AddrIrqRaw, 1'b0, 32'd0, 4'h0};
          @(negedge clk);
          irq_event = level;
          irq_status_model |= level;
          checked_access(a);
          @(negedge clk);
          irq_event = '0;
        end
        default: ;
      endcase
      if (test_draws.range(2) == 0) begin
        repeat (test_draws.range(4, 1)) @(posedge pclk);
      end
      checked_access(random_access());
      if (n % 16 == 15) check_quiet("random traffic");
    end
    check_quiet("end of random traffic");
  endtask

  // Forked branches share these instead of task variables, which Verilator mishandles there.
  access_t trial_victim;
  bit trial_done, trial_err, trial_hit, trial_finished, trial_core;
  logic [31:0] trial_rdata;
  realtime trial_start;
  phase_e trial_phase;
  int trial_length;

  // An event in the clk_i cycle of a clearing write must leave its bit set.
  task automatic w1c_collision();
    trial_victim = '{AddrIrqStatus, 1'b1, 32'h0000_07FF, 4'hF};
    fire_events(11'h7FF);
    fork
      apb_access(trial_victim, trial_done, trial_err, trial_rdata, trial_start);
      begin
        @(negedge clk iff dut.acc_valid);
        irq_event = 11'h081;
        @(negedge clk);
        irq_event = '0;
      end
    join
    if (!trial_done || trial_err) fail("W1C collision write failed");
    irq_status_model = 11'h081;
    check_quiet("W1C collision");
  endtask

  // Partition counts out of range are refused, also when a byte write would leave them there.
  task automatic mode_limits();
    logic [3:0] parts[8] = '{4'd0, 4'd9, 4'd15, 4'd1, 4'd8, 4'd0, 4'd5, 4'd12};
    for (int i = 0; i < 8; i++) begin
      checked_access('{AddrMode, 1'b1, 32'(test_draws.next32()) & ~32'hF00 | (32'(parts[i]) << 8), 4'hF});
      checked_access('{AddrMode, 1'b1, 32'(parts[i]) << 8, 4'b0010});
      checked_access('{AddrMode, 1'b1, 32'(test_draws.next32()), 4'b0001});
      checked_access('{AddrMode, 1'b0, 32'd0, 4'h0});
    end
    check_quiet("mode limits");
  endtask

  // RESET TRIALS
  task automatic wait_phase(phase_e phase);
    case (phase)
      PH_SETUP: wait (psel && !penable);
      PH_REQ:   wait (dut.req_q && !dut.ack_q);
      PH_ACK:   wait (dut.req_q && dut.ack_q);
      PH_RTZ:   wait (!dut.req_q && dut.ack_q);
      PH_RESP:  wait (pready);
      default:  ;
    endcase
  endtask

  task automatic pulse_reset(bit core, realtime length);
    if (core) begin
      rst_n = 1'b0;
      core_resets++;
      core_assert_time = $realtime;
      model_core_reset();
      #(length);
      rst_n = 1'b1;
      core_release_time = $realtime;
    end else begin
      presetn = 1'b0;
      apb_resets++;
      #(length);
      presetn = 1'b1;
    end
  endtask

  function automatic realtime reset_length(bit core, int choice);
    if (core) begin
      case (choice)
        0: return tc;
        1: return tc * test_draws.range(90, 10) / 100.0;
        default: return tp * test_draws.range(5, 2) + tc;
      endcase
    end
    case (choice)
      0: return tp;
      1: return tp * test_draws.range(90, 10) / 100.0;
      default: return tp * test_draws.range(5, 2);
    endcase
  endfunction

  // A write that the reset interrupts, then an access as early as the bus allows after it.
  task automatic reset_trial(bit core, phase_e phase, int length_choice);
    access_t victim;
    access_t probe;
    bit done, err, hit, victim_done;
    logic [31:0] rdata;
    realtime start_time, release_time;
    int target = test_draws.range(3);
    int index, sub;
    logic [31:0] old_value, new_value;
    int cmd_before[6];
    int cmd_at_release[6];
    bit exp_err;
    logic [31:0] exp_rdata;

    // Victim write and its possible outcomes
    case (target)
      0: begin
        index = test_draws.range(NumRw - 1, 1);
        victim = '{RwRegs[index].addr, 1'b1, test_draws.next32(), 4'hF};
        old_value = rw_value[index];
        new_value = victim.wdata & RwRegs[index].mask;
      end
      1: begin
        victim = '{AddrCmd, 1'b1, 32'h0000_003F, 4'hF};
        old_value = '0;
        new_value = '0;
      end
      2: begin
        @(negedge clk);
        status.thp_armed = 1'b0;
        index = test_draws.range(3);
        sub = test_draws.range(23);
        victim = '{AddrThp + 16'(128 * index + 4 * sub), 1'b1, test_draws.next32(), 4'hF};
        old_value = sext(32'(thp_model[index][sub]), 14);
        new_value = sext(victim.wdata, 14);
      end
      default: begin
        fire_events(11'h7FF);
        victim = '{AddrIrqStatus, 1'b1, 32'(11'(test_draws.next32()) | 11'h001), 4'hF};
        old_value = 32'(irq_status_model);
        new_value = 32'(irq_status_model & ~victim.wdata[10:0]);
      end
    endcase
    probe = '{victim.addr, 1'b0, 32'd0, 4'h0};
    if (target == 1) probe.addr = AddrVersion;
    if (phase == PH_IDLE) new_value = old_value;
    cmd_before = cmd_seen;
    hit = 1'b0;

    // Victim and reset race
    if (phase == PH_IDLE) begin
      done = 1'b0;
      repeat (test_draws.range(3)) @(posedge pclk);
      #(test_draws.range(99) * tp / 100.0);
      hit = 1'b1;
      pulse_reset(core, reset_length(core, length_choice));
    end else begin
      // Once the reset has started, the pulse always runs to its end.
      trial_victim = victim;
      trial_core = core;
      trial_phase = phase;
      trial_length = length_choice;
      trial_hit = 1'b0;
      trial_finished = 1'b0;
      fork
        begin
          apb_access(trial_victim, trial_done, trial_err, trial_rdata, trial_start);
          trial_finished = 1'b1;
        end
        begin
          fork
            begin
              wait_phase(trial_phase);
              #(test_draws.range(99) * (tp < tc ? tp : tc) / 100.0);
              trial_hit = 1'b1;
              pulse_reset(trial_core, reset_length(trial_core, trial_length));
            end
            wait (trial_finished && !trial_hit);
          join_any
          disable fork;
        end
      join
      hit  = trial_hit;
      done = trial_done;
      err  = trial_err;
    end
    if (!hit) begin
      if (!done || err) fail($sformatf("victim %h failed without a reset", victim.addr));
      else commit(victim);
      return;
    end
    phase_hits[core][phase]++;
    victim_done    = done && !err;
    release_time   = $realtime;
    cmd_at_release = cmd_seen;

    if (core) begin
      // The victim may complete normally only if its write was executed before the reset,
      // whose effect the reset then undoes.
      if (done && err) flag_refusals++;
      if (!done && phase != PH_IDLE && presetn) fail("victim aborted by a clk_i reset");
    end else if (done) begin
      if (err) fail($sformatf("victim %h refused around an APB reset", victim.addr));
      else commit(victim);
    end

    // Probe in the first cycle the bus allows
    forever begin
      predict(probe, exp_err, exp_rdata);
      apb_access(probe, done, err, rdata, start_time);
      if (!done) begin
        fail("probe aborted");
        return;
      end
      if (!err) break;
      if (!core) begin
        fail($sformatf("probe %h refused after an APB reset", probe.addr));
        return;
      end
      flag_refusals++;
      if (start_time > release_time + 8 * tp + 4 * tc) begin
        fail($sformatf(
             "probe refused %0.3f ns after the clk_i reset (Tp %0.3f, Tc %0.3f)",
             start_time - release_time,
             tp,
             tc
             ));
        return;
      end
    end
    if (!core && $realtime > release_time + 16 * tp + 10 * tc) begin
      fail($sformatf("probe after the APB reset took %0.3f ns", $realtime - release_time));
    end

    if (core) begin
      // Nothing of the victim may survive the reset.
      if (rdata !== exp_rdata) begin
        fail($sformatf(
             "after the clk_i reset %h reads %h, expected %h", probe.addr, rdata, exp_rdata));
      end
      for (int b = 0; b < 6; b++) begin
        if (cmd_seen[b] != cmd_at_release[b]) fail("command pulse after the clk_i reset");
        if (cmd_seen[b] > cmd_before[b] + 1) fail("command pulsed twice around a reset");
        cmd_expected[b] = cmd_seen[b];
      end
    end else begin
      // The interrupted write took effect once or not at all.
      if (target == 1) begin
        for (int b = 0; b < 6; b++) begin
          if (cmd_seen[b] - cmd_before[b] != cmd_seen[0] - cmd_before[0] ||
              cmd_seen[b] - cmd_before[b] > 1) begin
            fail($sformatf(
                 "command bit %0d pulsed %0d times around an APB reset (bit 0 %0d)",
                 b,
                 cmd_seen[b] - cmd_before[b],
                 cmd_seen[0] - cmd_before[0]
                 ));
          end
          cmd_expected[b] = cmd_seen[b];
        end
      end else if (victim_done ? rdata !== new_value : rdata !== old_value && rdata !== new_value) begin
        fail($sformatf(
             "after the APB reset %h reads %h, expected %h or %h",
             probe.addr,
             rdata,
             old_value,
             new_value
             ));
      end else if (rdata === new_value && rdata !== old_value) begin
        commit(victim);
      end
    end
    check_quiet(core ? "clk_i reset trial" : "APB reset trial");
  endtask

  task automatic reset_trials();
    for (int core = 0; core < 2; core++) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        for (int length_choice = 0; length_choice < 3; length_choice++) begin
          reset_trial(core[0], phase_e'(phase), length_choice);
          random_traffic(4);
        end
      end
    end
  endtask

  // An access whose setup cycle is the first cycle after each reset.
  task automatic first_cycle_after_reset(bit core);
    access_t a = '{AddrDeskew, 1'b1, test_draws.next32(), 4'hF};
    access_t probe = '{AddrDeskew, 1'b0, 32'd0, 4'h0};
    bit done, err;
    logic [31:0] rdata;
    realtime start_time, release_time;
    repeat (4) @(posedge pclk);
    pulse_reset(core, core ? tc : tp);
    release_time = $realtime;
    apb_access(a, done, err, rdata, start_time);
    if (!done) fail("first access after reset aborted");
    if (err && !core) fail("first access after the APB reset refused");
    if (err && core) flag_refusals++;
    if (!err) commit(a);
    if (core && $realtime < release_time + 8 * tp + 4 * tc) begin
      #(release_time + 8 * tp + 4 * tc - $realtime);
      @(posedge pclk);
    end
    checked_access(probe);
    check_quiet("first cycle after reset");
  endtask

  // EPOCHS
  task automatic new_clocks();
    realtime ratios [9] = '{0.25, 0.4, 0.77, 1.0, 1.31, 2.9, 5.3, 11.7, 24.0};
    realtime periods[4] = '{2.5, 2.5, 3.3, 5.0};
    realtime ratio;
    tc = periods[test_draws.range(3)];
    ratio = ratios[test_draws.range(8)];
    tp = tc * ratio * (1.0 + test_draws.range(50) / 1000.0);
    if (tp < 0.8) tp = 0.8;
    $display("epoch clocks: Tc %0.3f ns, Tp %0.3f ns", tc, tp);
  endtask

  // MAIN
  initial begin
    if ($value$plusargs("EPOCHS=%d", num_epochs));
    if ($value$plusargs("ACCESSES=%d", accesses_per_epoch));
    model_core_reset();
    randomize_inputs();
    #(20 * tp);
    presetn = 1'b1;
    #(test_draws.range(99) * 0.1);
    rst_n = 1'b1;
    core_release_time = $realtime;
    #(8 * tp + 4 * tc);
    @(posedge pclk);

    for (int epoch = 0; epoch < num_epochs && errors < MaxErrors; epoch++) begin
      new_clocks();
      repeat (4) @(posedge pclk);
      random_traffic(accesses_per_epoch / 2);
      w1c_collision();
      mode_limits();
      first_cycle_after_reset(1'b1);
      first_cycle_after_reset(1'b0);
      reset_trials();
      random_traffic(accesses_per_epoch / 2);
    end

    for (int core = 0; core < 2; core++) begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        if (phase_hits[core][phase] == 0) begin
          fail($sformatf("no %s reset landed in phase %s", core ? "clk_i" : "APB", phase_e'(phase)
               ));
        end
      end
    end
    $display("%0d accesses, %0d error responses, %0d refused during clk_i resets", access_count,
             error_responses, flag_refusals);
    finish();
  end

  initial begin
    #(Watchdog);
    fail("watchdog expired");
    finish();
  end

  task automatic finish();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  endtask

endmodule

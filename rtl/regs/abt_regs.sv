// APB4 register block with a four-phase crossing into the clk_i domain.
`include "abt_assert.svh"

module abt_regs
  import abt_pkg::*;
(
    input logic pclk_i,
    input logic presetn_i,
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,    // ignored
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // CONFIGURATION AND STATUS
    output cfg_t                                                  cfg_o,
    output cmd_t                                                  cmd_o,
    output logic    [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] thp_shadow_o,
    input  status_t                                               status_i,
    input  logic    [  NUM_IRQ-1:0]                               irq_event_i,
    input  logic    [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_i,
    input  logic    [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_lt_i,
    input  logic    [NUM_PAIRS-1:0][DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_taps_i,
    input  logic    [NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_i,

    // SNAPSHOT WINDOW
    output logic                   snap_req_o,
    output logic                   snap_we_o,
    output logic [SNAP_ADDR_W-1:0] snap_addr_o,
    output logic [ APB_DATA_W-1:0] snap_wdata_o,
    input  logic                   snap_ack_i,
    input  logic [ APB_DATA_W-1:0] snap_rdata_i,
    input  logic                   snap_err_i
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_RESP
  } apb_state_e;

  typedef enum logic [1:0] {
    CORE_WAIT_LOW,  // after reset, until the request has been seen low
    CORE_IDLE,
    CORE_BUSY,
    CORE_ACK
  } core_state_e;

  // RESETS AS SEEN FROM PCLK
  logic apb_rst_n;  // presetn_i, released on pclk_i
  logic core_rst_apb_n;  // rst_ni, asserted at once, released on pclk_i

  abt_rst_sync u_apb_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(apb_rst_n)
  );

  abt_rst_sync u_core_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_apb_n)
  );

  // CROSSING SIGNALS
  logic                    req_q;  // pclk_i
  logic                    req_core;  // req_q on clk_i
  logic                    ack_q;  // clk_i
  logic                    ack_apb;  // ack_q on pclk_i
  logic                    core_live_q;  // clk_i side has seen the request low since its reset
  logic                    core_live_apb;
  logic                    core_down_apb;
  logic [  APB_ADDR_W-1:0] addr_q;
  logic                    write_q;
  logic [  APB_DATA_W-1:0] wdata_q;
  logic [APB_DATA_W/8-1:0] strb_q;
  logic [  APB_DATA_W-1:0] resp_rdata_q;
  logic                    resp_err_q;

  // The flag that blocks APB during a clk_i reset. Its first two flops are cleared at once by
  // rst_ni through u_core_rst_sync and stay clear until the clk_i side reports that it has seen
  // the request low, so a reset of a single clk_i cycle is still caught.
  abt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_live_sync (
      .clk_i (pclk_i),
      .rst_ni(core_rst_apb_n),
      .d_i   (core_live_q),
      .q_o   (core_live_apb)
  );

  // The APB state machine samples the flag through two more flops because the flag falls
  // asynchronously. This synchronizer and the acknowledge synchronizer are reset by the raw
  // presetn_i, so both hold settled values by the time apb_rst_n releases the state machine.
  abt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_down_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (!core_live_apb),
      .q_o   (core_down_apb)
  );

  abt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (ack_q),
      .q_o   (ack_apb)
  );

  // The request resets to high so that a request held across a clk_i reset is never taken.
  abt_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_q),
      .q_o   (req_core)
  );

  // APB SIDE
  apb_state_e apb_state_q, apb_state_d;
  logic req_d;
  logic launch;
  logic pready_q, pready_d;
  logic pslverr_q, pslverr_d;
  logic [APB_DATA_W-1:0] prdata_q, prdata_d;

  always_comb begin
    apb_state_d = apb_state_q;
    req_d       = req_q;
    launch      = 1'b0;
    pready_d    = 1'b0;
    pslverr_d   = 1'b0;
    prdata_d    = prdata_q;

    if (req_q && ack_apb) begin
      req_d = 1'b0;
    end

    unique case (apb_state_q)
      APB_IDLE: begin
        if (psel_i && core_down_apb) begin
          pready_d    = 1'b1;
          pslverr_d   = 1'b1;
          prdata_d    = '0;
          apb_state_d = APB_RESP;
        end else if (psel_i && !req_q && !ack_apb) begin
          launch      = 1'b1;
          req_d       = 1'b1;
          apb_state_d = APB_WAIT;
        end
      end

      APB_WAIT: begin
        if (core_down_apb) begin
          req_d       = 1'b0;
          pready_d    = 1'b1;
          pslverr_d   = 1'b1;
          prdata_d    = '0;
          apb_state_d = APB_RESP;
        end else if (ack_apb) begin
          pready_d    = 1'b1;
          pslverr_d   = resp_err_q;
          prdata_d    = resp_rdata_q;
          apb_state_d = APB_RESP;
        end
      end

      APB_RESP: apb_state_d = APB_IDLE;

      default: apb_state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge pclk_i or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q <= APB_IDLE;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      pready_q    <= pready_d;
      pslverr_q   <= pslverr_d;
      prdata_q    <= prdata_d;
    end
  end

  // The request belongs to the handshake, not to the bus, so an APB reset leaves it for the
  // clk_i side to acknowledge and only a clk_i reset clears it.
  always_ff @(posedge pclk_i or negedge core_rst_apb_n) begin
    if (!core_rst_apb_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_d;
    end
  end

  // Held by the handshake from launch until the clk_i side has dropped its acknowledge.
  always_ff @(posedge pclk_i) begin
    if (launch) begin
      addr_q  <= paddr_i;
      write_q <= pwrite_i;
      wdata_q <= pwdata_i;
      strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  // Accesses are launched on psel_i alone, and the response always falls in the access phase.
  logic unused_apb;
  assign unused_apb = ^{pprot_i, penable_i};

  assign prdata_o   = prdata_q;
  assign pready_o   = pready_q;
  assign pslverr_o  = pslverr_q;

  // CLK_I SIDE
  core_state_e core_state_q, core_state_d;
  logic                  ack_d;
  logic                  core_live_d;
  logic                  acc_valid;
  logic                  acc_done;
  logic                  resp_load;
  logic [APB_DATA_W-1:0] acc_rdata;
  logic                  acc_err;

  assign acc_valid = core_state_q == CORE_IDLE && req_core;

  always_comb begin
    core_state_d = core_state_q;
    ack_d        = ack_q;
    core_live_d  = core_live_q;
    resp_load    = 1'b0;

    unique case (core_state_q)
      CORE_WAIT_LOW: begin
        if (!req_core) begin
          core_live_d  = 1'b1;
          core_state_d = CORE_IDLE;
        end
      end

      CORE_IDLE: begin
        if (req_core) begin
          if (acc_done) begin
            resp_load    = 1'b1;
            ack_d        = 1'b1;
            core_state_d = CORE_ACK;
          end else begin
            core_state_d = CORE_BUSY;
          end
        end
      end

      CORE_BUSY: begin
        if (acc_done) begin
          resp_load    = 1'b1;
          ack_d        = 1'b1;
          core_state_d = CORE_ACK;
        end
      end

      CORE_ACK: begin
        if (!req_core) begin
          ack_d        = 1'b0;
          core_state_d = CORE_IDLE;
        end
      end

      default: core_state_d = CORE_WAIT_LOW;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_state_q <= CORE_WAIT_LOW;
      ack_q        <= 1'b0;
      core_live_q  <= 1'b0;
    end else begin
      core_state_q <= core_state_d;
      ack_q        <= ack_d;
      core_live_q  <= core_live_d;
    end
  end

  // The response is not reset, so the APB side reads a stable word even when rst_ni falls
  // between the acknowledge and its arrival on pclk_i.
  always_ff @(posedge clk_i) begin
    if (resp_load) begin
      resp_rdata_q <= acc_rdata;
      resp_err_q   <= acc_err;
    end
  end

  // REGISTER FILE
  abt_regs_file u_file (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .acc_valid_i (acc_valid),
      .acc_addr_i  (addr_q),
      .acc_write_i (write_q),
      .acc_wdata_i (wdata_q),
      .acc_strb_i  (strb_q),
      .acc_done_o  (acc_done),
      .acc_rdata_o (acc_rdata),
      .acc_err_o   (acc_err),
      .cfg_o       (cfg_o),
      .cmd_o       (cmd_o),
      .thp_shadow_o(thp_shadow_o),
      .status_i    (status_i),
      .irq_event_i (irq_event_i),
      .mse_i       (mse_i),
      .mse_lt_i    (mse_lt_i),
      .dfe_taps_i  (dfe_taps_i),
      .dc_offset_i (dc_offset_i),
      .irq_o       (irq_o),
      .snap_req_o  (snap_req_o),
      .snap_we_o   (snap_we_o),
      .snap_addr_o (snap_addr_o),
      .snap_wdata_o(snap_wdata_o),
      .snap_ack_i  (snap_ack_i),
      .snap_rdata_i(snap_rdata_i),
      .snap_err_i  (snap_err_i)
  );

  // ASSERTIONS
  // The pclk_i checks are disabled by the synchronized resets, which stay low until an edge
  // after the reset pulse, so that a pulse shorter than a cycle disables them as well.

  // APB protocol seen from the slave
  `ABT_ASSERT_IMPLY(apb_enable_in_select, penable_i, psel_i, pclk_i, apb_rst_n)
  `ABT_ASSERT_IMPLY(apb_ready_in_access, pready_o, psel_i && penable_i, pclk_i, apb_rst_n)
  `ABT_ASSERT_NEXT(apb_select_held, psel_i && !pready_o, psel_i, pclk_i, apb_rst_n)
  `ABT_ASSERT_NEXT(apb_access_follows_setup, psel_i && !penable_i, penable_i, pclk_i, apb_rst_n)
  `ABT_ASSERT_NEXT(apb_payload_held, psel_i && penable_i && !pready_o, $stable(paddr_i) && $stable
                   (pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i), pclk_i, apb_rst_n)
  `ABT_ASSERT_NEXT(apb_ready_single, pready_o, !pready_o, pclk_i, apb_rst_n)
  `ABT_ASSERT_KNOWN(apb_ready_known, pready_o, pclk_i, apb_rst_n)
  `ABT_ASSERT_KNOWN(apb_error_known, pready_o ? pslverr_o : 1'b0, pclk_i, apb_rst_n)

  // Four-phase handshake, request side
  `ABT_ASSERT_NEXT(req_not_raised_over_ack, !req_q && ack_apb, !req_q, pclk_i, core_rst_apb_n)
  `ABT_ASSERT_NEXT(req_held_until_ack, req_q && !ack_apb && !core_down_apb, req_q, pclk_i,
                   core_rst_apb_n)
  `ABT_ASSERT_IMPLY(launch_only_when_settled, launch, !req_q && !ack_apb && !core_down_apb, pclk_i,
                    apb_rst_n)

  // Four-phase handshake, acknowledge side
  `ABT_ASSERT_NEXT(ack_held_with_req, ack_q && req_core, ack_q)
  `ABT_ASSERT_NEXT(ack_released, ack_q && !req_core, !ack_q)
  `ABT_ASSERT_IMPLY(ack_needs_live, ack_q, core_live_q)
  `ABT_ASSERT_IMPLY(access_needs_live, acc_valid, core_live_q)

  // The payload is held from before the request rises until the acknowledge has fallen.
  `ABT_ASSERT_NEXT(payload_held, req_core && core_state_q != CORE_WAIT_LOW, $stable(addr_q)
                   && $stable(write_q) && $stable(wdata_q) && $stable(strb_q))

`ifdef ABT_ASSERTIONS_ON
  // First access taken after a clk_i reset. The APB side launches it only once the live flag
  // has crossed, so it is looked for at any distance from the exit of CORE_WAIT_LOW. Its time
  // bound is measured by the testbench, which knows both clock periods.
  logic first_access_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_access_pending_q <= 1'b0;
    end else if (core_state_q == CORE_WAIT_LOW && core_state_d == CORE_IDLE) begin
      first_access_pending_q <= 1'b1;
    end else if (acc_valid) begin
      first_access_pending_q <= 1'b0;
    end
  end

  `ABT_COVER(cover_access_after_wait_low, first_access_pending_q && acc_valid)
`endif

endmodule

// Bench-side bundles of the APB port and the converter and PCS ports.
interface abt_apb_if (
    input logic pclk
);
  import abt_pkg::*;

  logic                           presetn;
  logic        [  APB_ADDR_W-1:0] paddr;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [  APB_DATA_W-1:0] pwdata;
  logic        [APB_DATA_W/8-1:0] pstrb;
  logic        [             2:0] pprot;
  logic        [  APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  int unsigned                    resets;  // falling edges of presetn

  always @(negedge presetn) resets++;

  // PROTOCOL CHECKS
  // Outside reset only; a reset of the clk_i domain alone keeps the APB side running.
  apb_error_has_ready :
  assert property (@(posedge pclk) disable iff (!presetn) (psel && penable && pslverr) |-> pready)
  else abt_tb_pkg::fail("pslverr_o without pready_o");

  apb_error_reads_zero :
  assert property (@(posedge pclk) disable iff (!presetn)
    (psel && penable && pready && pslverr) |-> (prdata == '0))
  else abt_tb_pkg::fail("prdata_o not zero with pslverr_o");

  apb_response_known :
  assert property (@(posedge pclk) disable iff (!presetn) (psel && penable) |-> !$isunknown(
      {pready, pslverr}
  ))
  else abt_tb_pkg::fail("unknown APB response");

  apb_read_data_known :
  assert property (@(posedge pclk) disable iff (!presetn)
    (psel && penable && pready && !pwrite) |-> !$isunknown(
      prdata
  ))
  else abt_tb_pkg::fail("unknown read data");

endinterface

interface abt_line_if (
    input logic clk
);
  import abt_pkg::*;

  logic                             rst_n;

  // converters
  logic [NUM_PAIRS-1:0][ ADC_W-1:0] adc_data;
  logic [NUM_PAIRS-1:0][ DAC_W-1:0] dac_data;
  logic                             conv_strobe;
  logic [  PHASE_W-1:0]             phase_code;

  // PCS
  logic [NUM_PAIRS-1:0][ PAM_W-1:0] tx_level;
  logic                             tx_precode;
  logic                             tx_strobe;
  logic [NUM_PAIRS-1:0][SOFT_W-1:0] rx_soft;
  logic [NUM_PAIRS-1:0][ PAM_W-1:0] rx_code;
  logic                             rx_strobe;
  logic                             rx_valid;
  logic                             rx_precode;
  logic                             retrain;
  logic [          3:0]             link_state;
  logic                             irq;

  // probe of the cancelled signal between the canceller sum and the AGC
  logic [NUM_PAIRS-1:0][   R_W-1:0] cancelled;
  logic                             cancelled_valid;

  // probes of the AGC average and the freeze at the converter
  logic [NUM_PAIRS-1:0][ AGC_W-1:0] agc_gain;
  logic                             agc_average;
  logic [NUM_PAIRS-1:0]             conv_freeze;
  logic [NUM_PAIRS-1:0]             conv_clip;  // clip flags to the sequencer

  // probe of the equalizer input, the AGC output
  logic [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq;
  logic                             eq_valid;

  // probe of the time base, high in the first cycle of a block
  logic                             block_start;

  // OUTPUTS IN RESET
  // Every strobe is low and the DAC is silent while rst_ni is low.
  reset_conv_strobe :
  assert property (@(negedge clk) !rst_n |-> conv_strobe === 1'b0)
  else
    abt_tb_pkg::fail($sformatf("conv_strobe_o is %b during reset of the clk_i domain", conv_strobe
                     ));

  reset_tx_strobe :
  assert property (@(negedge clk) !rst_n |-> tx_strobe === 1'b0)
  else
    abt_tb_pkg::fail($sformatf("pcs_tx_strobe_o is %b during reset of the clk_i domain", tx_strobe
                     ));

  reset_rx_strobe :
  assert property (@(negedge clk) !rst_n |-> (rx_strobe === 1'b0 && rx_valid === 1'b0))
  else
    abt_tb_pkg::fail("pcs_rx_strobe_o or pcs_rx_valid_o not low during reset of the clk_i domain");

  reset_dac_silent :
  assert property (@(negedge clk) !rst_n |-> dac_data === '0)
  else abt_tb_pkg::fail("dac_data_o not zero during reset of the clk_i domain");

  reset_link_idle :
  assert property (@(negedge clk) !rst_n |-> link_state === ST_IDLE)
  else abt_tb_pkg::fail("link_state_o not IDLE during reset of the clk_i domain");

  line_outputs_known :
  assert property (@(negedge clk) disable iff (!rst_n) !$isunknown(
      {conv_strobe, tx_strobe, rx_strobe, rx_valid, link_state, irq, phase_code}
  ))
  else abt_tb_pkg::fail("unknown control output");

  line_data_known :
  assert property (@(negedge clk) disable iff (!rst_n) conv_strobe |-> !$isunknown(dac_data))
  else abt_tb_pkg::fail("unknown DAC code");

  line_rx_known :
  assert property (@(negedge clk) disable iff (!rst_n) rx_strobe |-> !$isunknown(
      {rx_soft, rx_code}
  ))
  else abt_tb_pkg::fail("unknown RX symbol");

endinterface

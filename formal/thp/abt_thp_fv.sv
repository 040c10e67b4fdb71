// Formal harness of the precoder with free inputs and the shadow hold rule.
module abt_thp_fv
  import abt_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               sym_en_i,
    input logic                                               blk_start_i,
    input logic [  EPOCH_W-1:0]                               epoch_i,
    input logic                                               tx_silent_i,
    input logic                                               disarm_i,
    input logic [NUM_PAIRS-1:0][   PAM_W-1:0]                 level_i,
    input logic                                               precode_i,
    input logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] shadow_free_i,
    input logic                                               commit_i
);

  timebase_t                                               timebase;
  ctl_t                                                    ctl;
  logic      [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] shadow;
  logic      [NUM_PAIRS-1:0][   DAC_W-1:0]                 v;
  logic                                                    armed;

  always_comb begin
    timebase           = '0;
    timebase.sym_en    = sym_en_i;
    timebase.blk_start = blk_start_i;
    timebase.epoch     = epoch_i;
    ctl                = '0;
    ctl.tx_silent      = tx_silent_i;
    ctl.thp_disarm     = disarm_i;
    shadow             = shadow_free_i;
  end

  abt_thp u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timebase_i  (timebase),
      .ctl_i       (ctl),
      .level_i     (level_i),
      .precode_i   (precode_i),
      .shadow_i    (shadow),
      .commit_i    (commit_i),
      .v_o         (v),
      .v_valid_o   (),
      .armed_o     (armed),
      .precoding_o (),
      .swap_o      (),
      .swap_epoch_o()
  );

  // ENVIRONMENT
  // The registers hold the shadow at the end of every cycle with armed_o high.
  logic                                               armed_q;
  logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] shadow_q;

  always_ff @(posedge clk_i) begin
    armed_q  <= armed;
    shadow_q <= shadow;
  end

  // The trace starts in reset.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (armed_q) begin
      assume (shadow == shadow_q);
    end
  end

endmodule

// Four-pair Tomlinson-Harashima precoder with a shadow coefficient swap.
`include "abt_assert.svh"

module abt_thp
  import abt_pkg::*;
(
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Only some fields of the shared control structs are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timebase_t                                               timebase_i,
    input  ctl_t                                                    ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_PAIRS-1:0][   PAM_W-1:0]                 level_i,
    input  logic                                                    precode_i,
    input  logic      [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] shadow_i,
    input  logic                                                    commit_i,
    output logic      [NUM_PAIRS-1:0][   DAC_W-1:0]                 v_o,
    output logic                                                    v_valid_o,
    output logic                                                    armed_o,
    output logic                                                    precoding_o,
    output logic                                                    swap_o,
    output logic      [  EPOCH_W-1:0]                               swap_epoch_o
);

  // FORMATS
  localparam int unsigned LEVEL_W = PAM_W + 1;  // odd level -15..15
  localparam int unsigned SUM_W = DAC_W + THP_COEF_FRAC;  // wraps at 32 in units of 2^-15
  localparam int unsigned SUM_FRAC = DAC_FRAC + THP_COEF_FRAC;

  // The feedback sum is rounded half up to the DAC LSB before it is subtracted,
  // which is the same as adding this constant and truncating the difference.
  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'((1 << (THP_COEF_FRAC - 1)) - 1);

  // PIPELINE SHAPE
  localparam int unsigned FAR_FIRST = 4;  // first tap of the look-ahead groups
  localparam int unsigned GROUP_TAPS = 7;
  localparam int unsigned NUM_GROUPS = (THP_TAPS - FAR_FIRST + 1) / GROUP_TAPS;
  localparam int unsigned HIST_LEN = THP_TAPS - FAR_FIRST + 1;
  localparam int unsigned SWAP_STAGES = 5;  // decision to the output register of the swap symbol

  // Swap pipeline positions: each stage loads its taps one symbol before it first uses them.
  localparam int unsigned SWAP_FAR = 0;
  localparam int unsigned SWAP_TAP3 = 1;
  localparam int unsigned SWAP_TAP2 = 2;
  localparam int unsigned SWAP_TAP1 = 3;
  localparam int unsigned SWAP_DONE = 4;

  `ABT_STATIC_ASSERT((DAC_W - DAC_FRAC == 5) && (NUM_GROUPS * GROUP_TAPS == HIST_LEN),
                     "the DAC sign bit must weigh -16 and the look-ahead taps fill the groups")

  function automatic logic signed [LEVEL_W-1:0] pam_level(input logic [PAM_W-1:0] code);
    logic [LEVEL_W:0] twice;
    twice = {1'b0, code, 1'b0};
    return LEVEL_W'(twice - (LEVEL_W + 1)'(15));
  endfunction

  // Only the bits below the wrap are kept, so every sum is taken modulo 32.
  function automatic logic signed [SUM_W-1:0] tap_product(input logic signed [THP_COEF_W:0] coef,
                                                          input logic signed [DAC_W-1:0] v);
    return SUM_W'(coef) * SUM_W'(v);
  endfunction

  function automatic logic signed [THP_COEF_W:0] widen(input logic signed [THP_COEF_W-1:0] coef);
    return (THP_COEF_W + 1)'(coef);
  endfunction

  // CONTROL
  logic                   sym_en;
  logic                   armed_q;
  logic                   ready_d;
  logic                   ready_q;  // the symbol in the input stage is a swap symbol if precoded
  logic                   swap_now;
  logic [SWAP_STAGES-2:0] swap_q;
  logic [SWAP_STAGES-1:0] swap_stage;  // swap flags of the stages, the input stage first
  logic [    EPOCH_W-1:0] pending_epoch_q;
  logic [    EPOCH_W-1:0] swap_epoch_q;
  logic                   swap_pulse_q;
  logic [  SWAP_STAGES:0] precode_q;  // stage flags, the last one is at the output

  assign sym_en = timebase_i.sym_en;

  // The first precoded symbol, or the first symbol of a block while precoding. The flag is
  // registered on entry with the level, so the swap is decided in the input stage, from the
  // arming, disarm and block start of the cycle that took the symbol.
  assign ready_d    = armed_q && !swap_now && !ctl_i.thp_disarm &&
                      (!precode_q[0] || timebase_i.blk_start);
  assign swap_now   = ready_q && precode_q[0];
  assign swap_stage = {swap_q, swap_now};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (ctl_i.thp_disarm || swap_now) begin
      armed_q <= 1'b0;
    end else if (commit_i && !armed_o) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      swap_q    <= '0;
      precode_q <= '0;
    end else if (sym_en) begin
      ready_q   <= ready_d;
      swap_q    <= swap_stage[SWAP_STAGES-2:0];
      precode_q <= {precode_q[SWAP_STAGES-1:0], precode_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_epoch_q <= '0;
      swap_epoch_q    <= '0;
      swap_pulse_q    <= 1'b0;
    end else begin
      if (sym_en && ready_d) begin
        pending_epoch_q <= timebase_i.epoch;
      end
      if (sym_en && swap_stage[SWAP_DONE]) begin
        swap_epoch_q <= pending_epoch_q;
      end
      swap_pulse_q <= sym_en && swap_stage[SWAP_DONE];
    end
  end

  assign armed_o      = armed_q || (|swap_stage);
  assign precoding_o  = precode_q[SWAP_STAGES];
  assign swap_o       = swap_pulse_q;
  assign swap_epoch_o = swap_epoch_q;
  assign v_valid_o    = sym_en;

  // PER-PAIR DATAPATH
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : gen_pair

    logic signed [   LEVEL_W-1:0] level_q    [SWAP_STAGES];
    logic signed [THP_COEF_W-1:0] tap_q      [ 2:THP_TAPS];
    logic signed [  THP_COEF_W:0] neg_tap1_q;
    logic signed [     DAC_W-1:0] v_hist_q   [   HIST_LEN];
    logic signed [     SUM_W-1:0] group_sum_d[ NUM_GROUPS];
    logic signed [     SUM_W-1:0] group_sum_q[ NUM_GROUPS];
    logic signed [     SUM_W-1:0] near_sum_d;
    logic signed [     SUM_W-1:0] near_sum_q;
    logic signed [     SUM_W-1:0] rest_d;
    logic signed [     SUM_W-1:0] rest_q;
    // The bits below the DAC LSB only carry into the code.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [     SUM_W-1:0] loop_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [     DAC_W-1:0] v_d;

    // Level pipeline
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 0; s < SWAP_STAGES; s++) begin
          level_q[s] <= '0;
        end
      end else if (sym_en) begin
        level_q[0] <= pam_level(level_i[p]);
        for (int s = 1; s < SWAP_STAGES; s++) begin
          level_q[s] <= level_q[s-1];
        end
      end
    end

    // Active taps, loaded from the shadow in stage order
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int k = 2; k <= THP_TAPS; k++) begin
          tap_q[k] <= '0;
        end
        neg_tap1_q <= '0;
      end else if (sym_en) begin
        if (swap_stage[SWAP_FAR]) begin
          for (int k = FAR_FIRST; k <= THP_TAPS; k++) begin
            tap_q[k] <= shadow_i[p][k-1];
          end
        end
        if (swap_stage[SWAP_TAP3]) begin
          tap_q[3] <= shadow_i[p][2];
        end
        if (swap_stage[SWAP_TAP2]) begin
          tap_q[2] <= shadow_i[p][1];
        end
        if (swap_stage[SWAP_TAP1]) begin
          neg_tap1_q <= -$signed({shadow_i[p][0][THP_COEF_W-1], shadow_i[p][0]});
        end
      end
    end

    // Look-ahead groups, taps 4 to 24, two symbols ahead
    always_comb begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_sum_d[g] = '0;
        for (int j = 0; j < GROUP_TAPS; j++) begin
          group_sum_d[g] +=
              tap_product(widen(tap_q[FAR_FIRST+g*GROUP_TAPS+j]), v_hist_q[g*GROUP_TAPS+j]);
        end
      end
    end

    // Tap 3 and the groups
    always_comb begin
      near_sum_d = tap_product(widen(tap_q[3]), v_hist_q[0]);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        near_sum_d += group_sum_q[g];
      end
    end

    // Level, rounding and tap 2
    assign rest_d = $signed(
        {level_q[3], SUM_FRAC'(0)}
    ) + ROUND_BIAS - near_sum_q - tap_product(
        widen(tap_q[2]), v_hist_q[0]
    );

    // First-tap loop: one product and one add, then the wrap by truncation
    assign loop_sum = rest_q + tap_product(neg_tap1_q, v_hist_q[0]);
    assign v_d = precode_q[SWAP_STAGES-1] ? loop_sum[SUM_W-1-:DAC_W]
                                          : {level_q[SWAP_STAGES-1], DAC_FRAC'(0)};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          group_sum_q[g] <= '0;
        end
        near_sum_q <= '0;
        rest_q     <= '0;
        for (int d = 0; d < HIST_LEN; d++) begin
          v_hist_q[d] <= '0;
        end
      end else if (sym_en) begin
        group_sum_q <= group_sum_d;
        near_sum_q  <= near_sum_d;
        rest_q      <= rest_d;
        v_hist_q[0] <= v_d;
        for (int d = 1; d < HIST_LEN; d++) begin
          v_hist_q[d] <= v_hist_q[d-1];
        end
      end
    end

    assign v_o[p] = ctl_i.tx_silent ? '0 : v_hist_q[0];

    // ASSERTIONS
    `ABT_ASSERT(v_range_a, ($signed(v_hist_q[0]) >= -(16 <<< DAC_FRAC)) && ($signed(v_hist_q[0]
                ) < (16 <<< DAC_FRAC)))
    // Zero is allowed for the symbols in flight at reset.
    `ABT_ASSERT(bypass_level_a,
                precoding_o || (v_hist_q[0] == '0)
                                || ((v_hist_q[0][DAC_FRAC-1:0] == '0) && v_hist_q[0][DAC_FRAC]))
    `ABT_ASSERT(silent_a, !ctl_i.tx_silent || (v_o[p] == '0))
    `ABT_COVER(wrap_low_c, precoding_o && (v_hist_q[0] == DAC_W'(1 << (DAC_W - 1))))

  end : gen_pair

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(v_known_a, v_o)
  `ABT_ASSERT_KNOWN(armed_known_a, armed_o)
  `ABT_ASSERT_KNOWN(swap_known_a, swap_o)
  `ABT_ASSERT_ONEHOT0(one_swap_a, swap_stage)
  `ABT_ASSERT_IMPLY(armed_idle_a, armed_q, swap_q == '0)
  `ABT_ASSERT(shadow_held_a, !$past(armed_o) || $stable(shadow_i))
  `ABT_ASSERT_NEXT(swap_ends_arming_a, sym_en && swap_stage[SWAP_DONE], swap_o && !armed_o)
  `ABT_ASSERT_IMPLY(swap_pulse_a, swap_o, $past(armed_o))
  `ABT_COVER(swap_first_precoded_c, swap_now && !precode_q[1])
  `ABT_COVER(swap_block_start_c, swap_now && precode_q[1])
  `ABT_COVER(disarm_armed_c, armed_q && ctl_i.thp_disarm)

endmodule

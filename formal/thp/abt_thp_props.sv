// Reference properties of one precoder pair, bound into abt_thp.
`include "abt_assert.svh"

module abt_thp_props
  import abt_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // Only some fields of the shared control structs are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t                                    timebase_i,
    input ctl_t                                         ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [     PAM_W-1:0]                 level_i,
    input logic                                         precode_i,
    input logic        [  THP_TAPS-1:0][THP_COEF_W-1:0] shadow_i,
    input logic                                         commit_i,
    input logic        [     DAC_W-1:0]                 v_o,
    input logic                                         armed_o,
    input logic                                         precoding_o,
    input logic                                         swap_o,
    input logic        [   EPOCH_W-1:0]                 swap_epoch_o,
    // internal state of the pair
    input logic        [     DAC_W-1:0]                 v_hist_i,
    input logic        [           4:0]                 swap_stage_i,
    input logic                                         last_precode_i,
    input logic                                         armed_i,
    input logic        [   EPOCH_W-1:0]                 pending_epoch_i,
    input logic                                         swap_pulse_i,
    input logic        [           5:0]                 precode_stage_i,
    input logic signed [       PAM_W:0]                 level_stage_i  [         5],
    input logic signed [THP_COEF_W-1:0]                 tap_i          [2:THP_TAPS],
    input logic signed [  THP_COEF_W:0]                 neg_tap1_i
);

  // FORMATS
  localparam int unsigned STAGES = 5;  // symbol slots from the input register to the loop stage
  localparam int unsigned LOOP = STAGES - 1;
  localparam int unsigned FAR_STAGE = 1;  // taps 4 to 24
  localparam int unsigned TAP3_STAGE = 2;
  localparam int unsigned TAP2_STAGE = 3;
  localparam int unsigned SUM_W = DAC_W + THP_COEF_FRAC;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned LEVEL_W = PAM_W + 2;

  typedef logic [THP_TAPS-1:0][THP_COEF_W-1:0] tap_set_t;

  typedef struct packed {
    logic             valid;    // taken after reset
    logic [PAM_W-1:0] code;
    logic             precode;
    logic             swap;
  } symbol_t;

  function automatic logic signed [LEVEL_W-1:0] pam_level(input logic [PAM_W-1:0] code);
    return LEVEL_W'(2 * int'(code) - 15);
  endfunction

  // Half-up rounding of the feedback and the 10-bit wrap. Bits of the sum above
  // 2^20 (units of 2^-15) cannot reach the wrapped code, so the sum is kept at 20 bits.
  function automatic logic [DAC_W-1:0] precode_value(input logic [PAM_W-1:0] code,
                                                     input tap_set_t taps,
                                                     input logic [THP_TAPS-1:0][DAC_W-1:0] past);
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] feedback;
    logic signed [SUM_W-1:0] value;
    sum = '0;
    for (int k = 0; k < THP_TAPS; k++) begin
      sum += SUM_W'($signed(taps[k])) * SUM_W'($signed(past[k]));
    end
    feedback = (sum + SUM_W'(1 << (THP_COEF_FRAC - 1))) >>> THP_COEF_FRAC;
    value = (SUM_W'(pam_level(code)) <<< DAC_FRAC) - feedback;
    return value[DAC_W-1:0];
  endfunction

  function automatic logic [DAC_W-1:0] bypass_value(input logic [PAM_W-1:0] code);
    logic signed [ACC_W-1:0] value;
    value = ACC_W'(pam_level(code)) <<< DAC_FRAC;
    return value[DAC_W-1:0];
  endfunction

  // REFERENCE CONTROL
  logic                   sym_en;
  logic                   armed_q;
  logic                   last_precode_q;
  logic                   swap_take;
  logic                   in_flight;
  symbol_t  [ STAGES-1:0] stage_q;
  symbol_t                out_q;
  tap_set_t               pending_q;
  tap_set_t               active_q;
  logic     [EPOCH_W-1:0] take_epoch_q;
  logic     [EPOCH_W-1:0] epoch_q;
  logic                   swap_q;

  assign sym_en = timebase_i.sym_en;

  always_comb begin
    in_flight = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      in_flight |= stage_q[s].swap;
    end
  end

  assign swap_take = sym_en && armed_q && !ctl_i.thp_disarm && precode_i &&
                     (!last_precode_q || timebase_i.blk_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (ctl_i.thp_disarm || swap_take) begin
      armed_q <= 1'b0;
    end else if (commit_i && !armed_q && !in_flight) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_precode_q <= 1'b0;
      stage_q        <= '0;
      out_q          <= '0;
      pending_q      <= '0;
      active_q       <= '0;
      take_epoch_q   <= '0;
      epoch_q        <= '0;
      swap_q         <= 1'b0;
    end else begin
      if (swap_take) begin
        pending_q    <= shadow_i;
        take_epoch_q <= timebase_i.epoch;
      end
      if (sym_en) begin
        last_precode_q <= precode_i;
        stage_q[0]     <= '{valid: 1'b1, code: level_i, precode: precode_i, swap: swap_take};
        for (int s = 1; s < STAGES; s++) begin
          stage_q[s] <= stage_q[s-1];
        end
        out_q <= stage_q[LOOP];
        if (stage_q[LOOP].swap) begin
          active_q <= pending_q;
          epoch_q  <= take_epoch_q;
        end
      end
      swap_q <= sym_en && stage_q[LOOP].swap;
    end
  end

  // Set in force for the symbol in a stage: the new set once the swap symbol is there or past it.
  function automatic tap_set_t in_force(input int unsigned stage);
    logic newer;
    newer = 1'b0;
    for (int s = 0; s < STAGES; s++) begin
      if (s >= stage) newer |= stage_q[s].swap;
    end
    return newer ? pending_q : active_q;
  endfunction

  // REFERENCE DATAPATH
  // The feedback is taken from the codes that left the precoder, so a wrong code
  // is reported once and not carried into the reference.
  logic     [THP_TAPS-1:0][DAC_W-1:0] seen_q;  // codes on the output register, newest first
  logic     [THP_TAPS-1:0][DAC_W-1:0] past;  // [k-1] is the code of symbol n-k
  logic     [   DAC_W-1:0]            expected_d;
  logic     [   DAC_W-1:0]            expected_q;
  tap_set_t                           loop_set;

  assign loop_set = in_force(LOOP);
  assign past     = {seen_q[THP_TAPS-2:0], v_hist_i};

  always_comb begin
    if (!stage_q[LOOP].valid) begin
      expected_d = '0;
    end else if (stage_q[LOOP].precode) begin
      expected_d = precode_value(stage_q[LOOP].code, loop_set, past);
    end else begin
      expected_d = bypass_value(stage_q[LOOP].code);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= '0;
      expected_q <= '0;
    end else if (sym_en) begin
      seen_q     <= past;
      expected_q <= expected_d;
    end
  end

  // Level and flag stages, which make the bypass property inductive
  logic level_ok;

  always_comb begin
    level_ok = (precode_stage_i[STAGES] == out_q.precode);
    for (int s = 0; s < STAGES; s++) begin
      level_ok &= (precode_stage_i[s] == stage_q[s].precode) &&
                  (level_stage_i[s] == (stage_q[s].valid ? (PAM_W+1)'(pam_level(stage_q[s].code)) :
          '0));
    end
  end

  // TAPS SEEN BY EACH STAGE
  tap_set_t far_set;
  tap_set_t tap3_set;
  tap_set_t tap2_set;
  logic     far_ok;
  logic     swap_status_ok;

  assign far_set  = in_force(FAR_STAGE);
  assign tap3_set = in_force(TAP3_STAGE);
  assign tap2_set = in_force(TAP2_STAGE);

  always_comb begin
    far_ok = 1'b1;
    for (int k = 4; k <= THP_TAPS; k++) begin
      far_ok &= (tap_i[k] == $signed(far_set[k-1]));
    end
  end

  assign swap_status_ok = (armed_o == (armed_q || in_flight)) && (swap_o == swap_q) &&
                          (swap_epoch_o == epoch_q);

  // Stage flags and the held shadow, which make the tap properties inductive
  logic track_ok;

  always_comb begin
    track_ok = (last_precode_i == last_precode_q) && (armed_i == armed_q) &&
               !(armed_q && in_flight) && (swap_pulse_i == swap_q) &&
               (!in_flight || (shadow_i == pending_q && pending_epoch_i == take_epoch_q));
    for (int s = 0; s < STAGES; s++) begin
      track_ok &= (swap_stage_i[s] == stage_q[s].swap);
    end
  end

  // PROPERTIES FOR THE PROVER
  // The prover takes one expression per assertion, so each property is an
  // implication on the reference state above.
`ifdef FORMAL

`ifdef THP_FV_MODEL
  always_comb begin
    if (rst_ni) begin
      assert (v_hist_i == expected_q);
      assert (v_o == (ctl_i.tx_silent ? '0 : expected_q));
    end
  end
`endif

`ifdef THP_FV_BYPASS
  always_comb begin
    if (rst_ni) begin
      assert (out_q.precode || (v_hist_i == (out_q.valid ? bypass_value(out_q.code) : '0)));
      assert (precoding_o == out_q.precode);
      assert (!ctl_i.tx_silent || (v_o == '0));
      assert (level_ok);
    end
  end
`endif

`ifdef THP_FV_SWAP
  always_comb begin
    if (rst_ni) begin
      assert (far_ok);
      assert (tap_i[3] == $signed(tap3_set[2]));
      assert (tap_i[2] == $signed(tap2_set[1]));
      assert (neg_tap1_i == -$signed({loop_set[0][THP_COEF_W-1], loop_set[0]}));
      assert (swap_status_ok);
      assert (track_ok);
    end
  end
`endif

`else

  // PROPERTIES FOR SIMULATION
  localparam int unsigned WARM = THP_TAPS + STAGES + 1;  // symbol slots of history after reset

  logic [4:0] warm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (sym_en && warm_q != 5'(WARM)) begin
      warm_q <= warm_q + 5'd1;
    end
  end

  // Each code is the wrap of the level less the rounded feedback of the codes sent.
  `ABT_ASSERT(model_a, sym_en && warm_q == 5'(WARM) && out_q.precode |-> v_hist_i == precode_value(
                       out_q.code, active_q, seen_q))
  `ABT_ASSERT(bypass_a, sym_en && warm_q == 5'(WARM) && !out_q.precode |-> v_hist_i == bypass_value(
                        out_q.code) && !precoding_o)
  `ABT_ASSERT_IMPLY(expected_a, sym_en, v_hist_i == expected_q)
  `ABT_ASSERT_IMPLY(silent_a, ctl_i.tx_silent, v_o == '0)
  `ABT_ASSERT(level_track_a, level_ok)

  // Every stage sees the set of the symbol it works on.
  `ABT_ASSERT_IMPLY(far_taps_a, sym_en, far_ok)
  `ABT_ASSERT_IMPLY(tap3_a, sym_en, tap_i[3] == $signed(tap3_set[2]))
  `ABT_ASSERT_IMPLY(tap2_a, sym_en, tap_i[2] == $signed(tap2_set[1]))
  `ABT_ASSERT_IMPLY(tap1_a, sym_en, neg_tap1_i == -$signed({loop_set[0][THP_COEF_W-1], loop_set[0]}
                                                              ))
  `ABT_ASSERT(swap_status_a, swap_status_ok)
  `ABT_ASSERT(track_a, track_ok)

  // No tap moves without a swap in flight, whatever the shadow does.
  logic [THP_TAPS-1:0][THP_COEF_W:0] tap_word;

  always_comb begin
    tap_word[0] = neg_tap1_i;
    for (int k = 2; k <= THP_TAPS; k++) begin
      tap_word[k-1] = {1'b0, tap_i[k]};
    end
  end

  `ABT_ASSERT_NEXT(taps_held_a, !in_flight && !swap_take, $stable(tap_word))
  `ABT_COVER(swap_c, swap_take)
  `ABT_COVER(shadow_moves_c, !armed_o && $changed(shadow_i))

`endif

endmodule

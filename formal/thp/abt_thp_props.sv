// Reference properties of one precoder pair, bound into abt_thp.
`include "abt_assert.svh"

module abt_thp_props
  import abt_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // Only some fields of the shared control structs are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t                                             timebase_i,
    input ctl_t                                                  ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [              PAM_W-1:0]                 level_i,
    input logic                                                  precode_i,
    input logic        [           THP_TAPS-1:0][THP_COEF_W-1:0] shadow_i,
    input logic                                                  commit_i,
    input logic        [              DAC_W-1:0]                 v_o,
    input logic                                                  armed_o,
    input logic                                                  precoding_o,
    input logic                                                  swap_o,
    input logic        [            EPOCH_W-1:0]                 swap_epoch_o,
    // internal state of the pair
    input logic        [              DAC_W-1:0]                 v_hist_i,
    input logic        [                    4:0]                 swap_stage_i,
    input logic                                                  armed_i,
    input logic        [            EPOCH_W-1:0]                 pending_epoch_i,
    input logic                                                  swap_pulse_i,
    input logic        [                    5:0]                 precode_stage_i,
    input logic signed [                PAM_W:0]                 level_stage_i  [             5],
    input logic signed [         THP_COEF_W-1:0]                 tap_i          [    2:THP_TAPS],
    input logic signed [           THP_COEF_W:0]                 neg_tap1_i,
    // partial feedback sums of the pair
    input logic signed [              DAC_W-1:0]                 hist_i         [    THP_TAPS-3],
    input logic signed [DAC_W+THP_COEF_FRAC-1:0]                 group_sum_i    [(THP_TAPS-3)/7],
    input logic signed [DAC_W+THP_COEF_FRAC-1:0]                 near_sum_i,
    input logic signed [DAC_W+THP_COEF_FRAC-1:0]                 rest_i
);

  // FORMATS
  localparam int unsigned STAGES = 5;  // symbol slots from the input register to the loop stage
  localparam int unsigned LOOP = STAGES - 1;
  localparam int unsigned FAR_STAGE = 1;  // taps 4 to 24
  localparam int unsigned TAP3_STAGE = 2;
  localparam int unsigned TAP2_STAGE = 3;
  localparam int unsigned SUM_W = DAC_W + THP_COEF_FRAC;
  localparam int unsigned SUM_FRAC = DAC_FRAC + THP_COEF_FRAC;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned LEVEL_W = PAM_W + 2;
  localparam int unsigned HIST_LEN = THP_TAPS - 3;  // codes held for the look-ahead groups
  localparam int unsigned GROUP_TAPS = 7;
  localparam int unsigned NUM_GROUPS = HIST_LEN / GROUP_TAPS;
  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'((1 << (THP_COEF_FRAC - 1)) - 1);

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

  function automatic logic signed [SUM_W-1:0] coef_value(input logic [THP_COEF_W-1:0] tap);
    logic signed [THP_COEF_W:0] coef;
    coef = (THP_COEF_W + 1)'($signed(tap));
    return SUM_W'(coef);
  endfunction

  // Product of a tap and a code, modulo one period of the wrap
  function automatic logic signed [SUM_W-1:0] product(input logic [THP_COEF_W-1:0] tap,
                                                      input logic [DAC_W-1:0] code);
    return coef_value(tap) * SUM_W'($signed(code));
  endfunction

  // Sum of b_k * v_(n-k) over taps first to last, where codes[0] is v_(n-lag)
  function automatic logic signed [SUM_W-1:0] tap_sum(
      input logic [THP_TAPS-1:0][THP_COEF_W-1:0] taps, input logic [THP_TAPS-1:0][DAC_W-1:0] codes,
      input int first, input int last, input int lag);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int k = 1; k <= THP_TAPS; k++) begin
      if (k >= first && k <= last) begin
        sum += product(taps[k-1], codes[k-lag]);
      end
    end
    return sum;
  endfunction

  // Look-ahead group g (taps 4 + 7g to 10 + 7g) and the sum of taps 3 to 24 in the
  // grouping of the unit's note. The algebra proof shows that the grouping gives the
  // same sum as the plain one above.
  function automatic logic signed [SUM_W-1:0] group_sum(
      input logic [THP_TAPS-1:0][THP_COEF_W-1:0] taps, input logic [THP_TAPS-1:0][DAC_W-1:0] codes,
      input int group, input int lag);
    return tap_sum(taps, codes, 4 + group * GROUP_TAPS, 3 + (group + 1) * GROUP_TAPS, lag);
  endfunction

  function automatic logic signed [SUM_W-1:0] near_sum(
      input logic [THP_TAPS-1:0][THP_COEF_W-1:0] taps, input logic [THP_TAPS-1:0][DAC_W-1:0] codes,
      input int lag);
    logic signed [SUM_W-1:0] sum;
    sum = product(taps[2], codes[3-lag]);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sum += group_sum(taps, codes, g, lag);
    end
    return sum;
  endfunction

  // Level, rounding constant, taps 3 to 24 and then tap 2, in the unit's order
  function automatic logic signed [SUM_W-1:0] grouped_rest(
      input logic signed [PAM_W:0] level, input logic [THP_TAPS-1:0][THP_COEF_W-1:0] taps,
      input logic [THP_TAPS-1:0][DAC_W-1:0] codes, input int lag);
    return $signed({level, SUM_FRAC'(0)}) + ROUND_BIAS - near_sum(taps, codes, lag) -
        product(taps[1], codes[2-lag]);
  endfunction

  // The sum of taps 2 to 24 over any products, plain and in the grouping of the note,
  // where terms[k-1] stands for the product of tap k
  typedef logic signed [THP_TAPS-1:0][SUM_W-1:0] terms_t;

  function automatic logic signed [SUM_W-1:0] plain_terms(input terms_t terms);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int k = 2; k <= THP_TAPS; k++) begin
      sum += terms[k-1];
    end
    return sum;
  endfunction

  function automatic logic signed [SUM_W-1:0] near_terms(input terms_t terms);
    logic signed [SUM_W-1:0] near;
    logic signed [SUM_W-1:0] group;
    near = terms[2];
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group = '0;
      for (int k = 4 + g * GROUP_TAPS; k <= 3 + (g + 1) * GROUP_TAPS; k++) begin
        group += terms[k-1];
      end
      near += group;
    end
    return near;
  endfunction

  // Feedback sum P of a symbol whose newest past code is codes[0]. Bits of the sum
  // above 2^20 (units of 2^-15) cannot reach the wrapped code, so it is kept at 20 bits.
  function automatic logic signed [SUM_W-1:0] feedback_sum(
      input logic [THP_TAPS-1:0][THP_COEF_W-1:0] taps, input logic [THP_TAPS-1:0][DAC_W-1:0] codes);
    return product(taps[0], codes[0]) + tap_sum(taps, codes, 2, THP_TAPS, 1);
  endfunction

  // Half-up rounding of the feedback and the 10-bit wrap
  function automatic logic [DAC_W-1:0] wrap_code(input logic [PAM_W-1:0] code,
                                                 input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] feedback;
    logic signed [SUM_W-1:0] value;
    feedback = (sum + SUM_W'(1 << (THP_COEF_FRAC - 1))) >>> THP_COEF_FRAC;
    value = (SUM_W'(pam_level(code)) <<< DAC_FRAC) - feedback;
    return value[DAC_W-1:0];
  endfunction

  function automatic logic [DAC_W-1:0] precode_value(input logic [PAM_W-1:0] code,
                                                     input tap_set_t taps,
                                                     input logic [THP_TAPS-1:0][DAC_W-1:0] past);
    return wrap_code(code, feedback_sum(taps, past));
  endfunction

  // The same code in the form of the unit's note: tap 1 enters negated, the rounding
  // constant is added, and the code is taken from the top bits. The algebra proof
  // shows that both forms agree for every sum.
  function automatic logic signed [SUM_W-1:0] negated_coef(input logic [THP_COEF_W-1:0] tap);
    logic signed [THP_COEF_W:0] coef;
    coef = -$signed({tap[THP_COEF_W-1], tap});
    return SUM_W'(coef);
  endfunction

  function automatic logic signed [SUM_W-1:0] negated_product(input logic [THP_COEF_W-1:0] tap,
                                                              input logic [DAC_W-1:0] code);
    return negated_coef(tap) * SUM_W'($signed(code));
  endfunction

  // Level as the unit stores it, zero for a slot not filled since reset
  function automatic logic signed [PAM_W:0] stage_level(input symbol_t symbol);
    return symbol.valid ? (PAM_W + 1)'(pam_level(symbol.code)) : '0;
  endfunction

  // Level, rounding constant and the feedback of taps 2 to 24
  function automatic logic signed [SUM_W-1:0] rest_value(input logic signed [PAM_W:0] level,
                                                         input logic signed [SUM_W-1:0] rest_sum);
    return $signed({level, SUM_FRAC'(0)}) + ROUND_BIAS - rest_sum;
  endfunction

  function automatic logic [DAC_W-1:0] loop_code(input logic signed [SUM_W-1:0] rest,
                                                 input logic signed [SUM_W-1:0] tap1_term);
    logic signed [SUM_W-1:0] value;
    value = rest + tap1_term;
    return value[SUM_W-1-:DAC_W];
  endfunction

  function automatic logic [DAC_W-1:0] split_code(input logic [PAM_W-1:0] code,
                                                  input logic signed [SUM_W-1:0] tap1_term,
                                                  input logic signed [SUM_W-1:0] rest_sum);
    return loop_code(rest_value((PAM_W + 1)'(pam_level(code)), rest_sum), tap1_term);
  endfunction

  // A partner with the same taps passes the code through 1 + B(z), wraps the sum
  // into [-16, 16) and slices it to the nearest odd level.
  function automatic logic [PAM_W-1:0] slice(input logic [DAC_W-1:0] value,
                                             input logic signed [SUM_W-1:0] sum);
    logic [SUM_W-1:0] received;
    received = (SUM_W'($signed(value)) <<< THP_COEF_FRAC) + sum;
    return {~received[SUM_W-1], received[SUM_W-2-:PAM_W-1]};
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

  // Each symbol also carries its own set through the stages, so the set of a stage
  // after a shift is the set of the stage before it. The sums below use these copies.
  tap_set_t symbol_set_q[STAGES];
  tap_set_t out_set_q;
  logic     sets_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STAGES; s++) begin
        symbol_set_q[s] <= '0;
      end
      out_set_q <= '0;
    end else if (sym_en) begin
      if (swap_take) begin
        symbol_set_q[0] <= shadow_i;
      end
      for (int s = 1; s < STAGES; s++) begin
        symbol_set_q[s] <= symbol_set_q[s-1];
      end
      out_set_q <= symbol_set_q[LOOP];
    end
  end

  always_comb begin
    sets_ok = (out_set_q == active_q) && (out_q.valid || (out_q == '0));
    for (int s = 0; s < STAGES; s++) begin
      sets_ok &= (symbol_set_q[s] == in_force(s)) && (stage_q[s].valid || (stage_q[s] == '0));
    end
  end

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

  // Partial sums of the symbols in the pipeline, formed stage by stage as the unit's
  // note groups them. Each product takes the tap and the code from the unit's own
  // registers, which the relations below prove to hold the set in force for the
  // symbol and the codes sent, so that the prover meets each product only once.
  tap_set_t                              unit_set;
  logic        [THP_TAPS-1:0][DAC_W-1:0] unit_codes;
  logic signed [   SUM_W-1:0]            group_model_q[NUM_GROUPS];
  logic signed [   SUM_W-1:0]            near_model_q;
  logic signed [   SUM_W-1:0]            near_model;
  logic signed [   SUM_W-1:0]            rest_q;
  logic signed [   SUM_W-1:0]            out_rest_q;

  always_comb begin
    unit_set   = '0;
    unit_codes = '0;
    for (int k = 2; k <= THP_TAPS; k++) begin
      unit_set[k-1] = tap_i[k];
    end
    for (int d = 0; d < HIST_LEN; d++) begin
      unit_codes[d] = hist_i[d];
    end
    near_model = product(unit_set[2], unit_codes[0]);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      near_model += group_model_q[g];
    end
  end

  always_comb begin
    if (!stage_q[LOOP].valid) begin
      expected_d = '0;
    end else if (stage_q[LOOP].precode) begin
      expected_d = loop_code(rest_q, SUM_W'(neg_tap1_i) * SUM_W'($signed(unit_codes[0])));
    end else begin
      expected_d = bypass_value(stage_q[LOOP].code);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      expected_q   <= '0;
      near_model_q <= '0;
      rest_q       <= '0;
      out_rest_q   <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_model_q[g] <= '0;
      end
    end else if (sym_en) begin
      seen_q <= past;
      expected_q <= expected_d;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_model_q[g] <= group_sum(unit_set, unit_codes, g, 4);
      end
      near_model_q <= near_model;
      rest_q <= $signed(
          {stage_level(stage_q[TAP2_STAGE]), SUM_FRAC'(0)}
      ) + ROUND_BIAS - near_model_q - product(
          unit_set[1], unit_codes[0]
      );
      out_rest_q <= rest_q;
    end
  end

  // PARTIAL SUMS
  // The pipeline registers hold these sums for the symbols in their stages, which
  // makes the model property inductive.
  logic hist_ok;
  logic sums_ok;
  logic model_ok;

  always_comb begin
    hist_ok = 1'b1;
    for (int d = 1; d < HIST_LEN; d++) begin
      hist_ok &= (hist_i[d] == $signed(past[d]));
    end
  end

  // Groups work one symbol ahead of tap 3, which works one ahead of tap 2.
  always_comb begin
    tap_set_t group_set;
    tap_set_t near_set;
    group_set = symbol_set_q[FAR_STAGE+1];
    near_set  = symbol_set_q[TAP3_STAGE+1];
    sums_ok   = near_sum_i == near_sum(near_set, past, 2);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sums_ok &= group_sum_i[g] == group_sum(group_set, past, g, 3);
    end
    sums_ok &= rest_i == rest_q;
  end

  always_comb begin
    model_ok = (near_sum_i == near_model_q) && (rest_i == rest_q);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      model_ok &= group_sum_i[g] == group_model_q[g];
    end
  end

  // The rest sums in the form of the model, for the symbols that were taken
  logic rest_ok;

  assign rest_ok = (!stage_q[LOOP].valid || rest_q == rest_value(
      stage_level(stage_q[LOOP]), tap_sum(symbol_set_q[LOOP], past, 2, THP_TAPS, 1)
  )) && (!out_q.valid || out_rest_q == rest_value(
      stage_level(out_q), tap_sum(out_set_q, seen_q, 2, THP_TAPS, 1)
  ));

  // BACK-TO-BACK RECEIVER
  logic [PAM_W-1:0] decision;

  assign decision = slice(v_hist_i, feedback_sum(out_set_q, seen_q));

  // Level and flag stages, which make the bypass property inductive
  logic level_ok;

  always_comb begin
    level_ok = (precode_stage_i[STAGES] == out_q.precode);
    for (int s = 0; s < STAGES; s++) begin
      level_ok &= (precode_stage_i[s] == stage_q[s].precode) &&
          (level_stage_i[s] == stage_level(stage_q[s]));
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

  // Stage flags and the held shadow, which make the tap properties inductive. The unit decides
  // the swap a slot after the reference, so its arming may end only then.
  logic track_ok;

  always_comb begin
    track_ok = (precode_stage_i[0] == last_precode_q) &&
               (stage_q[0].swap || (armed_i == armed_q)) && !(armed_q && in_flight) &&
               (swap_pulse_i == swap_q) &&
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
  // Every relation also holds in reset, so none is guarded by it.
  always_comb begin
    assert (v_hist_i == expected_q);
    assert (v_o == (ctl_i.tx_silent ? '0 : expected_q));
    assert (hist_ok);
    assert (model_ok);
    assert (sets_ok);
    assert (far_ok);
    assert (tap_i[3] == $signed(tap3_set[2]));
    assert (tap_i[2] == $signed(tap2_set[1]));
    assert (neg_tap1_i == -$signed({loop_set[0][THP_COEF_W-1], loop_set[0]}));
    assert (track_ok);
    assert (level_ok);
  end
`endif

`ifdef THP_FV_ALGEBRA
  // Each step of the argument for every value, so that the model and link properties
  // follow from the pipeline proof. The operands are taken from the free shadow bits
  // and, for the grouped sum, also from the checker's history.
  logic        [                      PAM_W-1:0] any_code;
  logic        [                 THP_COEF_W-1:0] any_tap;
  logic        [                      DAC_W-1:0] any_value;
  logic signed [                      SUM_W-1:0] any_product;
  logic signed [                      SUM_W-1:0] any_rest;
  logic signed [                      SUM_W-1:0] any_sum;
  logic        [THP_TAPS*(THP_COEF_W+DAC_W)-1:0] any_bits;
  terms_t                                        any_terms;
  logic signed [                        PAM_W:0] any_level;

  assign any_bits    = {shadow_i, seen_q};
  assign any_terms   = any_bits[THP_TAPS*SUM_W-1:0];
  assign any_level   = stage_level(stage_q[0]);
  assign any_code    = shadow_i[0][PAM_W-1:0];
  assign any_tap     = shadow_i[1];
  assign any_value   = shadow_i[2][DAC_W-1:0];
  assign any_product = {shadow_i[3], shadow_i[4][SUM_W-THP_COEF_W-1:0]};
  assign any_rest    = {shadow_i[5], shadow_i[6][SUM_W-THP_COEF_W-1:0]};
  assign any_sum     = {shadow_i[7], shadow_i[8][SUM_W-THP_COEF_W-1:0]};

  always_comb begin
    assert (negated_coef(any_tap) == -coef_value(any_tap));
    assert ((-any_product) * SUM_W'($signed(
        any_value
    )) == -(any_product * SUM_W'($signed(
        any_value
    ))));
    assert (split_code(
        any_code, -any_product, any_rest
    ) == wrap_code(
        any_code, any_product + any_rest
    ));
    assert (slice(wrap_code(any_code, any_sum), any_sum) == any_code);
    // The rest in the unit's grouping equals the rest over the plain sum, for any
    // products.
    assert ($signed(
        {any_level, SUM_FRAC'(0)}
    ) + ROUND_BIAS - near_terms(
        any_terms
    ) - any_terms[1] == rest_value(
        any_level, plain_terms(any_terms)
    ));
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
  `ABT_ASSERT_IMPLY(link_a, out_q.valid && out_q.precode, decision == out_q.code)
  `ABT_ASSERT(rest_a, rest_ok)
  // The model registers, formed from the unit's own taps and codes, against the same
  // grouped sums over the reference sets and codes
  `ABT_ASSERT_IMPLY(rest_grouped_a, stage_q[LOOP].valid, rest_q == grouped_rest(
                    stage_level(stage_q[LOOP]), symbol_set_q[LOOP], past, 1))
  `ABT_ASSERT_IMPLY(split_form_a, out_q.valid && out_q.precode, v_hist_i == loop_code(
                    out_rest_q, negated_product(out_set_q[0], seen_q[0])
                    ) && v_hist_i == split_code(out_q.code, negated_product(out_set_q[0], seen_q[0]
                                                ), tap_sum(out_set_q, seen_q, 2, THP_TAPS, 1)))
  `ABT_ASSERT(partial_sums_a, hist_ok && sums_ok && sets_ok && model_ok)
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

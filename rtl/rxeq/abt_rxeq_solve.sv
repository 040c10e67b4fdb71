// Conjugate-gradient solver of the equalizer start, one pair at a time on eight shared multipliers.
module abt_rxeq_solve
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_solve_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         pin_i,
    input  logic                         pin_negative_i,
    input  logic        [ID_NOISE_W-1:0] noise_i,
    output logic        [ID_INDEX_W-1:0] index_o,
    input  logic signed [  ID_TAP_W-1:0] tap_i,
    output logic                         busy_o,
    output logic                         reading_o,
    output logic                         done_o,
    output logic signed [FFE_COEF_W-1:0] ffe_o         [FFE_TAPS],
    output logic signed [THP_COEF_W-1:0] dfe_o         [DFE_TAPS]
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int W = SOLVE_W;
  localparam int RW = SOLVE_R_W;
  localparam int AW = SOLVE_ACC_W;
  localparam int EW = SOLVE_EXP_W;
  localparam int unsigned StepW = 9;
  localparam int unsigned IterW = $clog2(SOLVE_ITERATIONS + 1);
  localparam int QuoBits = W - 1;
  localparam int RemW = W + 1;
  localparam exp_t ZeroExp = -EW'(2 ** (EW - 3));
  localparam exp_t NoiseExp = -EW'(2 * EQ_FRAC + 12);  // sum of 4,096 squares
  localparam exp_t TapExp = -EW'(ID_TAP_FRAC);
  localparam exp_t FfeFrac = EW'(FFE_COEF_W - 2);
  localparam exp_t DfeFrac = EW'(THP_COEF_W - 4);
  // A pinned main tap of 1.0 is 4/9 in the solution, whose taps leave as 9/4 of x. A pin of -1.0
  // takes the mantissa negated.
  localparam logic signed [W-1:0] PinMantissa = W'((4 * 2 ** (W - 1) + 4) / 9);
  localparam exp_t PinExp = -EW'(W - 1);
  localparam logic [W-2:0] UnitMantissa = (W - 1)'(2 ** (W - 2));
  localparam exp_t UnitExp = -EW'(W - 2);

  `ABT_STATIC_ASSERT(FFE_TAPS % LANES == 0 && DFE_TAPS % LANES == 0,
                     "abt_rxeq_solve: the tap counts must fill the lanes")

  // STATE
  solve_state_e state_q;
  logic sweep_q;
  logic [StepW-1:0] out_q;
  logic [GROUP_W-1:0] group_q;
  logic [2:0] drain_q;
  logic [IterW-1:0] iter_q;
  logic pin_q;  // the main tap is held, and one more iteration runs first
  logic minus_q;  // the held main tap is -1.0
  logic prelude;
  logic last_iteration;

  // PINNED MAIN TAP
  // The solve keeps x at FFE_MAIN at its pin and solves for the other taps. The first
  // iteration of a pinned solve takes p as the pin alone with alpha 1 and beta 0, so that
  // x becomes the pin and r becomes b - A x with the main entry cleared. The main entry of
  // every product A p is cleared from then on, which keeps r and p at zero there.
  assign prelude = pin_q && iter_q == '0;
  assign last_iteration = iter_q == IterW'(SOLVE_ITERATIONS - (pin_q ? 0 : 1));

  // VECTORS AND SCALARS
  logic signed [W-1:0] span_q[SOLVE_SPAN];  // G at lags -31 to 24
  logic signed [RW-1:0] auto_q[FFE_TAPS];  // R(k) with the noise on R(0)
  logic signed [W-1:0] x_q[FFE_TAPS];
  logic signed [W-1:0] r_q[FFE_TAPS];
  logic signed [W-1:0] p_q[FFE_TAPS];
  // A p, the DFE span times p in its first 24, or G(l - k) in the autocorrelation
  logic signed [W-1:0] ap_q[FFE_TAPS];
  logic signed [AW-1:0] wide_q[FFE_TAPS];  // results before normalization
  logic [AW-1:0] bits_q;  // OR of the magnitudes written to wide_q
  logic signed [AW-1:0] acc_q;
  logic signed [EW-1:0] acc_lead_q;  // leading bit of acc_q's magnitude
  logic signed [EW-1:0] exp_g_q;
  logic signed [EW-1:0] exp_auto_q;
  logic signed [EW-1:0] exp_x_q;
  logic signed [EW-1:0] exp_r_q;
  logic signed [EW-1:0] exp_p_q;
  logic signed [EW-1:0] exp_span_q;
  logic signed [EW-1:0] exp_ap_q;
  logic signed [EW-1:0] exp_wide_q;  // units of wide_q and acc_q
  logic [W-2:0] rr_q;
  logic signed [EW-1:0] exp_rr_q;
  logic [W-2:0] rr_new_q;
  logic signed [EW-1:0] exp_rr_new_q;
  logic [W-2:0] curve_q;
  logic signed [EW-1:0] exp_curve_q;
  logic curve_ok_q;
  logic [W-2:0] alpha_q;
  logic signed [EW-1:0] exp_alpha_q;
  logic [W-2:0] beta_q;
  logic signed [EW-1:0] exp_beta_q;
  logic [ID_NOISE_W-1:0] noise_q;
  logic signed [ID_TAP_W-1:0] tap_q;

  // PHASE SIZES
  logic [StepW-1:0] outs;
  logic [GROUP_W-1:0] groups;
  logic [2:0] drain;
  logic is_op_phase;

  always_comb begin
    outs = StepW'(1);
    groups = GROUP_W'(GROUPS);
    drain = '0;
    is_op_phase = 1'b0;
    unique case (state_q)
      SolvePeak: begin
        outs   = StepW'(ID_LAGS + 1);
        groups = 3'd1;
      end
      SolveAuto: begin
        outs = StepW'(ID_LAGS + 1);
        is_op_phase = 1'b1;
      end
      SolveDfeSpan, SolveDfe: begin
        outs = StepW'(DFE_TAPS);
        is_op_phase = 1'b1;
      end
      SolveProduct: begin
        outs = StepW'(FFE_TAPS);
        groups = GROUP_W'(GROUPS + SPAN_GROUPS);
        is_op_phase = 1'b1;
      end
      SolveDotStart, SolveDotCurve, SolveDotResidual, SolveUpdateX, SolveUpdateR, SolveUpdateP: begin
        is_op_phase = 1'b1;
      end
      SolveNormSpan: groups = GROUP_W'(SPAN_GROUPS);
      SolveAlpha, SolveBeta: begin
        outs   = StepW'(QuoBits);
        groups = 3'd1;
      end
      SolveOut: begin
        outs   = StepW'(FFE_TAPS + DFE_TAPS);
        groups = 3'd1;
      end
      SolveNoise, SolveInit: groups = 3'd1;
      default: ;
    endcase
    if (is_op_phase) drain = 3'(PIPE_DEPTH);
  end

  logic finish;

  assign finish = !sweep_q && drain_q == drain && state_q != SolveIdle;

  // ISSUE
  // Units of the elementwise updates: the larger of product and addend sets the top bit.
  exp_t elem_exp_prod;
  exp_t elem_exp_add;
  exp_t elem_top;
  exp_t elem_units;
  exp_t span_shift;

  always_comb begin
    unique case (state_q)
      SolveUpdateX: begin
        elem_exp_prod = exp_alpha_q + exp_p_q;
        elem_exp_add  = exp_x_q;
      end
      SolveUpdateR: begin
        elem_exp_prod = exp_alpha_q + exp_ap_q;
        elem_exp_add  = exp_r_q;
      end
      default: begin
        elem_exp_prod = exp_beta_q + exp_p_q;
        elem_exp_add  = exp_r_q;
      end
    endcase
    if (elem_exp_prod + EW'(PROD_TOP) > elem_exp_add + EW'(W - 1)) begin
      elem_top = elem_exp_prod + EW'(PROD_TOP);
    end else begin
      elem_top = elem_exp_add + EW'(W - 1);
    end
    elem_units = elem_top - EW'(ELEM_HEADROOM);
    span_shift = (exp_g_q + exp_span_q) - (exp_auto_q + exp_p_q);
  end

  op_t issue;
  logic signed [RW-1:0] opa[LANES];
  logic signed [W-1:0] opb[LANES];
  logic signed [W-1:0] addend[LANES];
  logic [DEST_W-1:0] k[LANES];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      k[j] = DEST_W'(group_q[1:0] * LANES + j);
    end
  end

  abt_rxeq_solve_operands u_operands (
      .state_i         (state_q),
      .sweep_i         (sweep_q),
      .dest_i          (out_q[DEST_W-1:0]),
      .dest_zero_i     (out_q == '0),
      .group_i         (group_q),
      .last_i          (group_q == groups - 1'b1),
      .span_i          (span_q),
      .auto_i          (auto_q),
      .x_i             (x_q),
      .r_i             (r_q),
      .p_i             (p_q),
      .ap_i            (ap_q),
      .alpha_i         (alpha_q),
      .beta_i          (beta_q),
      .elem_shift_i    (elem_exp_prod - elem_units),
      .elem_shift_add_i(elem_exp_add - elem_units),
      .span_shift_i    (span_shift),
      .issue_o         (issue),
      .opa_o           (opa),
      .opb_o           (opb),
      .addend_o        (addend)
  );

  // LANES
  // The shifts are spent in the lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t lane_op;
  op_t sum_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [AW-1:0] lane[LANES];
  logic signed [AW-1:0] sum;

  abt_rxeq_solve_lanes u_lanes (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .issue_i  (issue),
      .opa_i    (opa),
      .opb_i    (opb),
      .addend_i (addend),
      .lane_op_o(lane_op),
      .lane_o   (lane),
      .sum_op_o (sum_op),
      .sum_o    (sum)
  );

  logic signed [AW-1:0] acc_next;
  logic [AW-1:0] lane_bits;
  logic [DEST_W-1:0] result[LANES];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      result[j] = DEST_W'(lane_op.group[1:0] * LANES + j);
    end
    lane_bits = '0;
    for (int j = 0; j < LANES; j++) begin
      lane_bits = lane_bits | magnitude(lane[j]);
    end
  end

  assign acc_next = (sum_op.first ? '0 : acc_q) + sum;

  // CONTROL AND RESULTS
  logic [ID_INDEX_W-1:0] slot;
  logic signed [EW-1:0] norm_shift;
  logic signed [EW-1:0] acc_shift;
  logic [W-2:0] acc_mantissa;
  logic signed [AW-1:0] tap_wide;
  logic signed [W-1:0] tap_norm;
  logic signed [AW-1:0] auto_zero;
  logic signed [AW-1:0] noise_wide;
  logic [StepW-1:0] ahead;
  logic signed [AW-1:0] ahead_value;
  logic signed [AW-1:0] out_value;
  logic signed [EW-1:0] out_amount;
  logic out_ffe_q;  // the tap read ahead is an FFE tap
  logic signed [AW-1:0] converted;
  logic [RemW-1:0] den;
  logic [RemW-1:0] rem_q;
  logic [W-2:0] quo_q;
  logic signed [EW-1:0] quo_exp;
  logic quo_ok;

  // One read of the wide results per lane serves the autocorrelation sums and the
  // normalizer, and one normalizer per lane serves every vector. The autocorrelation adds
  // 288 products of 22-bit words, each at most 2^42 in magnitude, so its sums fit AUTO_W bits.
  logic signed [AW-1:0] entry[LANES];
  logic signed [AUTO_W-1:0] auto_sum[LANES];
  logic signed [AW-1:0] norm[LANES];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      entry[j] = wide_q[(state_q==SolveAuto)?result[j] : k[j]];
      auto_sum[j] = AUTO_W'(entry[j]) + AUTO_W'(lane[j]);
      norm[j] = normalize(entry[j], norm_shift, EW'((state_q == SolveNormAuto) ? RW : W));
    end
  end

  assign slot = (out_q >= StepW'(ID_LAGS)) ? ID_INDEX_W'(ID_LAGS - 1) : ID_INDEX_W'(out_q);
  // Normalization keeps the largest magnitude just under the sign bit of the target width.
  assign norm_shift = lead(bits_q) + EW'(2) - EW'((state_q == SolveNormAuto) ? RW : W);
  assign acc_shift = acc_lead_q + EW'(2 - W);
  assign acc_mantissa = $unsigned((W - 1)'(normalize(acc_q, acc_shift, EW'(W))));
  assign tap_wide = AW'(tap_q);
  assign tap_norm = W'(normalize(tap_wide, exp_g_q - TapExp, EW'(W)));
  assign noise_wide = AW'({1'b0, noise_q});
  assign auto_zero = wide_q[0] + scale(noise_wide, NoiseExp - exp_wide_q);

  // The output conversion reads its tap, shift and width one cycle ahead, so that the read
  // select and the conversion with its write-back take a cycle each. The tap read ahead is
  // never the one written back in the same cycle, and the exponents hold through SolveOut.
  always_comb begin
    ahead = (state_q == SolveOut && sweep_q) ? out_q + 1'b1 : '0;
    if (ahead < StepW'(FFE_TAPS)) begin
      // 9/4 of x, the FFE taps per level for a target of 9
      ahead_value = AW'(x_q[ahead[4:0]]) * AW'(9);
    end else begin
      ahead_value = wide_q[5'(ahead-StepW'(FFE_TAPS))];
    end
  end

  always_ff @(posedge clk_i) begin
    out_value <= ahead_value;
    out_ffe_q <= ahead < StepW'(FFE_TAPS);
    if (ahead < StepW'(FFE_TAPS)) begin
      out_amount <= exp_x_q - EW'(2) + FfeFrac;
    end else begin
      out_amount <= exp_wide_q + DfeFrac;
    end
  end

  assign converted = convert(out_value, out_amount, EW'(out_ffe_q ? FFE_COEF_W : THP_COEF_W));

  always_comb begin
    if (state_q == SolveAlpha) begin
      den = RemW'(curve_q);
      quo_ok = curve_ok_q && rr_q != '0;
      quo_exp = exp_rr_q - exp_curve_q - EW'(QuoBits - 1);
    end else begin
      den = RemW'(rr_q);
      quo_ok = rr_q != '0 && rr_new_q != '0;
      quo_exp = exp_rr_new_q - exp_rr_q - EW'(QuoBits - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SolveIdle;
      sweep_q <= 1'b0;
      out_q   <= '0;
      group_q <= '0;
      drain_q <= '0;
      iter_q  <= '0;
      pin_q   <= 1'b0;
      minus_q <= 1'b0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (sweep_q) begin
        if (group_q == groups - 1'b1) begin
          group_q <= '0;
          if (out_q == outs - 1'b1) begin
            sweep_q <= 1'b0;
          end else begin
            out_q <= out_q + 1'b1;
          end
        end else begin
          group_q <= group_q + 1'b1;
        end
      end else if (finish) begin
        sweep_q <= 1'b1;
        out_q   <= '0;
        group_q <= '0;
        drain_q <= '0;
        unique case (state_q)
          SolvePeak: state_q <= SolveAuto;
          SolveAuto: state_q <= SolveNoise;
          SolveNoise: state_q <= SolveNormAuto;
          SolveNormAuto: state_q <= SolveInit;
          SolveInit: state_q <= SolveDotStart;
          SolveDotStart: state_q <= SolveDfeSpan;
          SolveDfeSpan: state_q <= SolveNormSpan;
          SolveNormSpan: state_q <= SolveProduct;
          SolveProduct: state_q <= SolveNormProduct;
          SolveNormProduct: state_q <= SolveDotCurve;
          SolveDotCurve: state_q <= SolveAlpha;
          SolveAlpha: state_q <= SolveUpdateX;
          SolveUpdateX: state_q <= SolveNormX;
          SolveNormX: state_q <= SolveUpdateR;
          SolveUpdateR: state_q <= SolveNormR;
          SolveNormR: state_q <= SolveDotResidual;
          SolveDotResidual: state_q <= SolveBeta;
          SolveBeta: state_q <= SolveUpdateP;
          SolveUpdateP: state_q <= SolveNormP;
          SolveNormP: begin
            iter_q  <= iter_q + 1'b1;
            state_q <= last_iteration ? SolveDfe : SolveDfeSpan;
          end
          SolveDfe: state_q <= SolveOut;
          default: begin
            state_q <= SolveIdle;
            sweep_q <= 1'b0;
            done_o  <= 1'b1;
          end
        endcase
      end else if (!sweep_q && state_q != SolveIdle) begin
        drain_q <= drain_q + 1'b1;
      end
      if (start_i && state_q == SolveIdle) begin
        state_q <= SolvePeak;
        sweep_q <= 1'b1;
        out_q   <= '0;
        group_q <= '0;
        drain_q <= '0;
        iter_q  <= '0;
        pin_q   <= pin_i;
        minus_q <= pin_i && pin_negative_i;
      end
    end
  end

  // Read only while a solve runs, which loads the noise at its start
  always_ff @(posedge clk_i) begin
    tap_q <= tap_i;
    if (start_i && state_q == SolveIdle) noise_q <= noise_i;
  end

  // Vectors and exponents need no reset, because every solve writes them before it reads them.
  always_ff @(posedge clk_i) begin
    // peak of the identified taps
    if (state_q == SolvePeak && sweep_q && out_q != '0) begin
      bits_q <= bits_q | magnitude(tap_wide);
    end

    // lane results
    // The leading bit is found beside the sum rather than behind acc_q, which keeps the
    // search out of the normalization of the dot product's result.
    if (sum_op.kind == OpDot) begin
      acc_q <= acc_next;
      acc_lead_q <= lead(magnitude(acc_next));
      if (sum_op.last && sum_op.write) begin
        wide_q[sum_op.dest] <= acc_next;
        bits_q <= bits_q | magnitude(acc_next);
      end
    end
    for (int j = 0; j < LANES; j++) begin
      if (lane_op.kind == OpAccum) begin
        wide_q[result[j]] <= AW'(auto_sum[j]);
      end else if (lane_op.kind == OpElem) begin
        wide_q[result[j]] <= lane[j];
      end
    end
    if (lane_op.kind == OpElem) begin
      bits_q <= bits_q | lane_bits;
    end

    // autocorrelation window, one identified tap per four cycles
    if (state_q == SolveAuto && sweep_q && group_q == GROUP_W'(GROUPS - 1) &&
        out_q < StepW'(ID_LAGS)) begin
      ap_q[0] <= tap_norm;
      for (int i = 1; i < FFE_TAPS; i++) begin
        ap_q[i] <= ap_q[i-1];
      end
      if (out_q < StepW'(SOLVE_SPAN)) span_q[out_q[5:0]] <= tap_norm;
    end

    // normalization of wide_q into a vector, eight entries a cycle
    if (sweep_q) begin
      for (int j = 0; j < LANES; j++) begin
        unique case (state_q)
          SolveNormAuto: auto_q[k[j]] <= RW'(norm[j]);
          SolveNormSpan: ap_q[k[j]] <= W'(norm[j]);
          SolveNormProduct: ap_q[k[j]] <= (pin_q && k[j] == DEST_W'(FFE_MAIN)) ? '0 : W'(norm[j]);
          SolveNormX: x_q[k[j]] <= W'(norm[j]);
          SolveNormR: r_q[k[j]] <= W'(norm[j]);
          SolveNormP: p_q[k[j]] <= W'(norm[j]);
          default: ;
        endcase
      end
    end

    // divider, one quotient bit a cycle
    if ((state_q == SolveAlpha || state_q == SolveBeta) && sweep_q) begin
      if (rem_q >= den) begin
        rem_q <= (rem_q - den) << 1;
        quo_q <= {quo_q[W-3:0], 1'b1};
      end else begin
        rem_q <= rem_q << 1;
        quo_q <= {quo_q[W-3:0], 1'b0};
      end
    end

    // output conversion in place, one tap a cycle
    if (state_q == SolveOut && sweep_q) begin
      if (out_q < StepW'(FFE_TAPS)) begin
        x_q[out_q[4:0]] <= W'(converted);
      end else begin
        wide_q[DEST_W'(out_q-StepW'(FFE_TAPS))] <= converted;
      end
    end

    // phase starts and ends
    if (start_i && state_q == SolveIdle) begin
      bits_q <= '0;
    end
    if (finish) begin
      unique case (state_q)
        SolvePeak: begin
          exp_g_q <= TapExp + lead(bits_q) + EW'(2 - W);
          wide_q  <= '{default: '0};
          ap_q    <= '{default: '0};
        end
        SolveAuto: exp_wide_q <= 2 * exp_g_q;
        SolveNoise: begin
          wide_q[0] <= auto_zero;
          bits_q <= magnitude(auto_zero);
        end
        SolveNormAuto: exp_auto_q <= exp_wide_q + norm_shift;
        SolveInit: begin
          for (int i = 0; i < FFE_TAPS; i++) begin
            if (pin_q) begin
              r_q[i] <= (i == FFE_MAIN) ? '0 : span_q[ID_PRE-i];
              p_q[i] <= (i == FFE_MAIN) ? (minus_q ? -PinMantissa : PinMantissa) : '0;
            end else begin
              r_q[i] <= span_q[ID_PRE-i];
              p_q[i] <= span_q[ID_PRE-i];
            end
            x_q[i] <= '0;
          end
          exp_r_q <= exp_g_q;
          exp_p_q <= pin_q ? PinExp : exp_g_q;
          exp_x_q <= ZeroExp;
          exp_wide_q <= 2 * exp_g_q;
        end
        SolveDotStart: begin
          rr_q <= acc_mantissa;
          exp_rr_q <= exp_wide_q + acc_shift;
          bits_q <= '0;
          exp_wide_q <= exp_g_q + exp_p_q;
        end
        SolveDfeSpan: ;
        SolveNormSpan: begin
          exp_span_q <= exp_wide_q + norm_shift;
          bits_q <= '0;
          exp_wide_q <= exp_auto_q + exp_p_q;
        end
        SolveProduct: ;
        SolveNormProduct: begin
          exp_ap_q   <= exp_wide_q + norm_shift;
          exp_wide_q <= exp_p_q + exp_wide_q + norm_shift;
        end
        SolveDotCurve: begin
          curve_q <= acc_mantissa;
          exp_curve_q <= exp_wide_q + acc_shift;
          curve_ok_q <= acc_q > 0;
          rem_q <= RemW'(rr_q);
        end
        SolveAlpha: begin
          if (prelude) begin
            alpha_q <= UnitMantissa;
            exp_alpha_q <= UnitExp;
          end else begin
            alpha_q <= quo_ok ? quo_q : '0;
            exp_alpha_q <= quo_ok ? quo_exp : ZeroExp;
          end
          bits_q <= '0;
        end
        SolveUpdateX: exp_wide_q <= elem_units;
        SolveNormX: begin
          exp_x_q <= exp_wide_q + norm_shift;
          bits_q  <= '0;
        end
        SolveUpdateR: exp_wide_q <= elem_units;
        SolveNormR: begin
          exp_r_q <= exp_wide_q + norm_shift;
          exp_wide_q <= 2 * (exp_wide_q + norm_shift);
        end
        SolveDotResidual: begin
          rr_new_q <= acc_mantissa;
          exp_rr_new_q <= exp_wide_q + acc_shift;
          rem_q <= RemW'(acc_mantissa);
        end
        SolveBeta: begin
          beta_q <= (quo_ok && !prelude) ? quo_q : '0;
          exp_beta_q <= (quo_ok && !prelude) ? quo_exp : ZeroExp;
          rr_q <= rr_new_q;
          exp_rr_q <= exp_rr_new_q;
          bits_q <= '0;
        end
        SolveUpdateP: exp_wide_q <= elem_units;
        SolveNormP: begin
          exp_p_q <= exp_wide_q + norm_shift;
          bits_q <= '0;
          exp_wide_q <= last_iteration ? exp_g_q + exp_x_q : exp_g_q + exp_wide_q + norm_shift;
        end
        default: ;
      endcase
    end
  end

  // OUTPUTS
  // The taps are converted in place, in the FFE solution and the DFE results, and stay there
  // until the next solve has taken the block exponent of its identified taps.
  always_comb begin
    for (int i = 0; i < FFE_TAPS; i++) begin
      ffe_o[i] = FFE_COEF_W'(x_q[i]);
    end
    for (int i = 0; i < DFE_TAPS; i++) begin
      dfe_o[i] = THP_COEF_W'(wide_q[i]);
    end
  end

  assign index_o = slot;
  assign busy_o = state_q != SolveIdle;
  // The identified taps may change once the solver has read them.
  assign reading_o = state_q inside {SolvePeak, SolveAuto};

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_busy_known, {busy_o, reading_o})
  `ABT_ASSERT_KNOWN(a_done_known, done_o)
  `ABT_ASSERT_IMPLY(a_start_when_idle, start_i, !busy_o)
  `ABT_ASSERT_IMPLY(a_pinned_residual, pin_q && busy_o && !prelude,
                    r_q[FFE_MAIN] == '0 && p_q[FFE_MAIN] == '0)
  `ABT_ASSERT_IMPLY(a_positive_squares, state_q == SolveDotStart && finish, acc_q >= 0)
  `ABT_ASSERT_IMPLY(a_out_exponents_held, state_q == SolveOut && sweep_q,
                    $stable(exp_x_q) && $stable(exp_wide_q))
  `ABT_ASSERT_IMPLY(a_acc_lead,
                    finish && state_q inside {SolveDotStart, SolveDotCurve, SolveDotResidual},
                    acc_lead_q == lead(magnitude(acc_q)))
  for (genvar j = 0; j < LANES; j++) begin : g_auto_check
    `ABT_ASSERT_IMPLY(a_auto_in_range, lane_op.kind == OpAccum,
                      AW'(auto_sum[j]) == entry[j] + lane[j])
  end

endmodule

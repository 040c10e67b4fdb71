// Conjugate-gradient solver of the equalizer start, one pair at a time on eight shared multipliers.
module abt_rxeq_solve
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic        [ID_NOISE_W-1:0] noise_i,
    output logic        [ID_INDEX_W-1:0] index_o,
    input  logic signed [  ID_TAP_W-1:0] tap_i,
    output logic                         busy_o,
    output logic                         reading_o,
    output logic                         done_o,
    output logic signed [FFE_COEF_W-1:0] ffe_o    [FFE_TAPS],
    output logic signed [THP_COEF_W-1:0] dfe_o    [DFE_TAPS]
);

  `include "abt_assert.svh"

  // FORMATS
  localparam int Lanes = SOLVE_LANES;
  localparam int Groups = FFE_TAPS / Lanes;
  localparam int SpanGroups = DFE_TAPS / Lanes;
  localparam int W = SOLVE_W;
  localparam int RW = SOLVE_R_W;
  localparam int AW = SOLVE_ACC_W;
  localparam int EW = SOLVE_EXP_W;
  localparam int ProdW = RW + W;
  localparam int HalfW = ProdW + 2;
  localparam int unsigned PipeDepth = 4;  // cycles from the last issue to a result in wide_q
  localparam int unsigned StepW = 9;
  localparam int unsigned IterW = $clog2(SOLVE_ITERATIONS + 1);
  localparam int QuoBits = W - 1;
  localparam int RemW = W + 1;
  localparam int signed ProdTop = 2 * W - 2;  // top magnitude bit of a scalar times a vector
  localparam int signed Headroom = 46;  // elementwise results sit this far under their top bit
  localparam logic signed [EW-1:0] ZeroExp = -EW'(2 ** (EW - 3));
  localparam logic signed [EW-1:0] NoiseExp = -EW'(2 * EQ_FRAC + 12);  // sum of 4,096 squares
  localparam logic signed [EW-1:0] TapExp = -EW'(ID_TAP_FRAC);
  localparam logic signed [EW-1:0] FfeFrac = EW'(FFE_COEF_W - 2);
  localparam logic signed [EW-1:0] DfeFrac = EW'(THP_COEF_W - 4);

  `ABT_STATIC_ASSERT(FFE_TAPS % Lanes == 0 && DFE_TAPS % Lanes == 0,
                     "abt_rxeq_solve: the tap counts must fill the lanes")

  typedef enum logic [1:0] {
    OpNone,
    OpDot,   // lane products summed into one result
    OpElem,  // one result per lane, scalar times vector plus vector
    OpAccum  // one product per lane added to its result
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [2:0] group;
    logic [4:0] dest;
    logic first;
    logic last;
    logic write;  // a dot result goes to wide_q[dest]
    logic negate;
    logic signed [EW-1:0] shift;  // of the products
    logic signed [EW-1:0] shift_add;  // of the elementwise addend
  } op_t;

  // HELPERS
  // v times 2^amount, with right shifts arithmetic and shifts past the width clamped
  function automatic logic signed [AW-1:0] scale(input logic signed [AW-1:0] v,
                                                 input logic signed [EW-1:0] amount);
    localparam logic signed [EW-1:0] Width = EW'(AW);
    if (amount >= Width) begin
      scale = '0;
    end else if (amount >= 0) begin
      scale = v <<< amount;
    end else if (-amount >= Width) begin
      scale = v >>> (AW - 1);
    end else begin
      scale = v >>> (-amount);
    end
  endfunction

  // v times 2^-amount, rounded to nearest and held within `width` bits. The rounding matters,
  // because truncated 18-bit vectors cost pair 1 of the 100 m channel 0.3 dB.
  function automatic logic signed [AW-1:0] normalize(input logic signed [AW-1:0] v,
                                                     input logic signed [EW-1:0] amount,
                                                     input logic signed [EW-1:0] width);
    logic signed [AW-1:0] half;
    logic signed [AW-1:0] high;
    high = (AW'(1) <<< (width - EW'(1))) - AW'(1);
    if (amount <= 0) begin
      normalize = scale(v, -amount);
    end else begin
      half = scale(v, EW'(1) - amount) + AW'(1);
      normalize = half >>> 1;
      if (normalize > high) normalize = high;
    end
  endfunction

  function automatic logic [AW-1:0] magnitude(input logic signed [AW-1:0] v);
    magnitude = v[AW-1] ? ~v : v;
  endfunction

  function automatic logic signed [EW-1:0] lead(input logic [AW-1:0] bits);
    lead = '0;
    for (int i = 0; i < AW; i++) begin
      if (bits[i]) lead = EW'(i);
    end
  endfunction

  // v times 2^amount, rounded to nearest and saturated to `width` bits
  localparam int unsigned ConvW = AW + FFE_COEF_W;

  function automatic logic signed [AW-1:0] convert(input logic signed [AW-1:0] v,
                                                   input logic signed [EW-1:0] amount,
                                                   input logic signed [EW-1:0] width);
    logic signed [ConvW-1:0] wide;
    logic signed [ConvW-1:0] high;
    logic signed [ConvW-1:0] low;
    high = (ConvW'(1) <<< (width - EW'(1))) - ConvW'(1);
    low  = -high - ConvW'(1);
    if (amount < 0) begin
      wide = ConvW'(scale(scale(v, amount + EW'(1)) + AW'(1), -EW'(1)));
    end else if (amount == 0) begin
      wide = ConvW'(v);
    end else if (amount > width) begin
      wide = ConvW'(v) <<< width;
    end else begin
      wide = ConvW'(v) <<< amount;
    end
    if (wide > high) convert = AW'(high);
    else if (wide < low) convert = AW'(low);
    else convert = AW'(wide);
  endfunction

  // STATE
  solve_state_e state_q;
  logic sweep_q;
  logic [StepW-1:0] out_q;
  logic [2:0] group_q;
  logic [2:0] drain_q;
  logic [IterW-1:0] iter_q;

  // VECTORS AND SCALARS
  logic signed [W-1:0] span_q[SOLVE_SPAN];  // G at lags -31 to 24
  logic signed [W-1:0] window_q[FFE_TAPS];  // G(l - k) in the autocorrelation
  logic signed [RW-1:0] auto_q[FFE_TAPS];  // R(k) with the noise on R(0)
  logic signed [W-1:0] x_q[FFE_TAPS];
  logic signed [W-1:0] r_q[FFE_TAPS];
  logic signed [W-1:0] p_q[FFE_TAPS];
  logic signed [W-1:0] ap_q[FFE_TAPS];  // A p, or the DFE span times p in its first 24
  logic signed [AW-1:0] wide_q[FFE_TAPS];  // results before normalization
  logic [AW-1:0] bits_q;  // OR of the magnitudes written to wide_q
  logic signed [AW-1:0] acc_q;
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
  logic [2:0] groups;
  logic [2:0] drain;
  logic is_op_phase;

  always_comb begin
    outs = StepW'(1);
    groups = 3'(Groups);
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
        groups = 3'(Groups + SpanGroups);
        is_op_phase = 1'b1;
      end
      SolveDotStart, SolveDotCurve, SolveDotResidual, SolveUpdateX, SolveUpdateR, SolveUpdateP: begin
        is_op_phase = 1'b1;
      end
      SolveNormSpan: groups = 3'(SpanGroups);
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
    if (is_op_phase) drain = 3'(PipeDepth);
  end

  logic finish;

  assign finish = !sweep_q && drain_q == drain && state_q != SolveIdle;

  // ISSUE
  // Units of the elementwise updates: the larger of product and addend sets the top bit.
  logic signed [EW-1:0] elem_exp_prod;
  logic signed [EW-1:0] elem_exp_add;
  logic signed [EW-1:0] elem_top;
  logic signed [EW-1:0] elem_units;
  logic signed [EW-1:0] span_shift;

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
    if (elem_exp_prod + EW'(ProdTop) > elem_exp_add + EW'(W - 1)) begin
      elem_top = elem_exp_prod + EW'(ProdTop);
    end else begin
      elem_top = elem_exp_add + EW'(W - 1);
    end
    elem_units = elem_top - EW'(Headroom);
    span_shift = (exp_g_q + exp_span_q) - (exp_auto_q + exp_p_q);
  end

  op_t issue;
  logic signed [RW-1:0] opa[Lanes];
  logic signed [W-1:0] opb[Lanes];
  logic signed [W-1:0] addend[Lanes];
  logic [4:0] k[Lanes];
  logic [5:0] span_index[Lanes];
  logic [4:0] lag_index[Lanes];
  logic [4:0] dfe_index[Lanes];
  logic [5:0] span_reach[Lanes];
  logic [5:0] span_read[Lanes];
  logic [4:0] dest;
  logic [2:0] span_group;

  assign dest = out_q[4:0];
  assign span_group = group_q - 3'(Groups);

  always_comb begin
    issue = '0;
    issue.group = group_q;
    issue.dest = dest;
    issue.first = group_q == '0;
    issue.last = group_q == groups - 1'b1;
    for (int j = 0; j < Lanes; j++) begin
      k[j] = 5'(group_q[1:0] * Lanes + j);
      span_index[j] = 6'(dest) - 6'(k[j]) + 6'd32;
      lag_index[j] = (dest > k[j]) ? dest - k[j] : k[j] - dest;
      dfe_index[j] = 5'(span_group) * 5'(Lanes) + 5'(j);
      // G(o + 1 - k) in the span product, G(i - o) in A p. Lags past the span cannot occur,
      // and the index is held in range so that the read is defined.
      span_reach[j] = (state_q == SolveProduct) ? 6'(dfe_index[j]) + 6'd32 - 6'(dest) :
          span_index[j];
      span_read[j] = (span_reach[j] < 6'(SOLVE_SPAN)) ? span_reach[j] : '0;
      opa[j] = '0;
      opb[j] = '0;
      addend[j] = '0;
    end

    if (sweep_q) begin
      unique case (state_q)
        SolveAuto: begin
          issue.kind = (out_q != '0) ? OpAccum : OpNone;
          for (int j = 0; j < Lanes; j++) begin
            opa[j] = RW'(window_q[0]);
            opb[j] = window_q[k[j]];
          end
        end
        SolveDotStart, SolveDotResidual: begin
          issue.kind = OpDot;
          for (int j = 0; j < Lanes; j++) begin
            opa[j] = RW'(r_q[k[j]]);
            opb[j] = r_q[k[j]];
          end
        end
        SolveDotCurve: begin
          issue.kind = OpDot;
          for (int j = 0; j < Lanes; j++) begin
            opa[j] = RW'(p_q[k[j]]);
            opb[j] = ap_q[k[j]];
          end
        end
        SolveDfeSpan, SolveDfe: begin
          issue.kind  = OpDot;
          issue.write = 1'b1;
          for (int j = 0; j < Lanes; j++) begin
            opa[j] = RW'(span_q[span_read[j]]);
            opb[j] = (state_q == SolveDfe) ? x_q[k[j]] : p_q[k[j]];
          end
        end
        SolveProduct: begin
          issue.kind  = OpDot;
          issue.write = 1'b1;
          if (group_q >= 3'(Groups)) begin
            // DFE span: G(i - o) times the span product of DFE tap i
            issue.negate = 1'b1;
            issue.shift  = span_shift;
            for (int j = 0; j < Lanes; j++) begin
              opa[j] = RW'(span_q[span_read[j]]);
              opb[j] = ap_q[dfe_index[j]];
            end
          end else begin
            for (int j = 0; j < Lanes; j++) begin
              opa[j] = auto_q[lag_index[j]];
              opb[j] = p_q[k[j]];
            end
          end
        end
        SolveUpdateX, SolveUpdateR, SolveUpdateP: begin
          issue.kind = OpElem;
          issue.shift = elem_exp_prod - elem_units;
          issue.shift_add = elem_exp_add - elem_units;
          issue.negate = state_q == SolveUpdateR;
          for (int j = 0; j < Lanes; j++) begin
            unique case (state_q)
              SolveUpdateX: begin
                opa[j] = RW'({1'b0, alpha_q});
                opb[j] = p_q[k[j]];
                addend[j] = x_q[k[j]];
              end
              SolveUpdateR: begin
                opa[j] = RW'({1'b0, alpha_q});
                opb[j] = ap_q[k[j]];
                addend[j] = r_q[k[j]];
              end
              default: begin
                opa[j] = RW'({1'b0, beta_q});
                opb[j] = p_q[k[j]];
                addend[j] = r_q[k[j]];
              end
            endcase
          end
        end
        default: ;
      endcase
    end
  end

  // LANES
  op_t meta1_q;
  op_t meta2_q;
  op_t meta3_q;
  // The shifts are spent by the last stage.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t meta4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RW-1:0] opa_q[Lanes];
  logic signed [W-1:0] opb_q[Lanes];
  logic signed [W-1:0] addend1_q[Lanes];
  logic signed [ProdW-1:0] prod_q[Lanes];
  logic signed [AW-1:0] addend2_q[Lanes];
  logic signed [AW-1:0] lane3_q[Lanes];
  logic signed [AW-1:0] addend3_q[Lanes];
  logic signed [HalfW-1:0] half_q[2];
  logic signed [AW-1:0] lane4_q[Lanes];
  logic signed [AW-1:0] sum4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      meta2_q <= '0;
      meta3_q <= '0;
      meta4_q <= '0;
    end else begin
      meta1_q <= issue;
      meta2_q <= meta1_q;
      meta3_q <= meta2_q;
      meta4_q <= meta3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      // operands
      opa_q[j] <= opa[j];
      opb_q[j] <= opb[j];
      addend1_q[j] <= addend[j];

      // products
      prod_q[j] <= opa_q[j] * opb_q[j];
      addend2_q[j] <= scale(AW'(addend1_q[j]), meta1_q.shift_add);

      // elementwise terms
      lane3_q[j] <= scale(AW'(prod_q[j]), meta2_q.shift);
      addend3_q[j] <= addend2_q[j];
    end
    for (int h = 0; h < 2; h++) begin
      half_q[h] <= (HalfW'(prod_q[4*h]) + HalfW'(prod_q[4*h+1])) +
          (HalfW'(prod_q[4*h+2]) + HalfW'(prod_q[4*h+3]));
    end

    // sums
    sum4_q <= meta3_q.negate ? -scale(
        AW'(half_q[0]) + AW'(half_q[1]), meta3_q.shift
    ) : scale(
        AW'(half_q[0]) + AW'(half_q[1]), meta3_q.shift
    );
    for (int j = 0; j < Lanes; j++) begin
      if (meta3_q.kind == OpElem) begin
        lane4_q[j] <= meta3_q.negate ? addend3_q[j] - lane3_q[j] : addend3_q[j] + lane3_q[j];
      end else begin
        lane4_q[j] <= lane3_q[j];
      end
    end
  end

  logic signed [AW-1:0] acc_next;
  logic [AW-1:0] lane_bits;

  always_comb begin
    lane_bits = '0;
    for (int j = 0; j < Lanes; j++) begin
      lane_bits = lane_bits | magnitude(lane4_q[j]);
    end
  end

  assign acc_next = (meta4_q.first ? '0 : acc_q) + sum4_q;

  // CONTROL AND RESULTS
  logic [ID_INDEX_W-1:0] slot;
  logic signed [EW-1:0] norm_shift;
  logic signed [EW-1:0] acc_shift;
  logic [W-2:0] acc_mantissa;
  logic signed [AW-1:0] tap_wide;
  logic signed [W-1:0] tap_norm;
  logic signed [AW-1:0] auto_zero;
  logic signed [AW-1:0] noise_wide;
  logic signed [AW-1:0] out_value;
  logic signed [EW-1:0] out_amount;
  logic [RemW-1:0] den;
  logic [RemW-1:0] rem_q;
  logic [W-2:0] quo_q;
  logic signed [EW-1:0] quo_exp;
  logic quo_ok;

  assign slot = (out_q >= StepW'(ID_LAGS)) ? ID_INDEX_W'(ID_LAGS - 1) : ID_INDEX_W'(out_q);
  // Normalization keeps the largest magnitude just under the sign bit of the target width.
  assign norm_shift = lead(bits_q) + EW'(2) - EW'((state_q == SolveNormAuto) ? RW : W);
  assign acc_shift = lead(magnitude(acc_q)) + EW'(2 - W);
  assign acc_mantissa = $unsigned((W - 1)'(normalize(acc_q, acc_shift, EW'(W))));
  assign tap_wide = AW'(tap_q);
  assign tap_norm = W'(normalize(tap_wide, exp_g_q - TapExp, EW'(W)));
  assign noise_wide = AW'({1'b0, noise_q});
  assign auto_zero = wide_q[0] + scale(noise_wide, NoiseExp - exp_wide_q);

  always_comb begin
    if (out_q < StepW'(FFE_TAPS)) begin
      // 9/4 of x, the FFE taps per level for a target of 9
      out_value  = AW'(x_q[out_q[4:0]]) * AW'(9);
      out_amount = exp_x_q - EW'(2) + FfeFrac;
    end else begin
      out_value  = wide_q[5'(out_q-StepW'(FFE_TAPS))];
      out_amount = exp_wide_q + DfeFrac;
    end
  end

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
      done_o  <= 1'b0;
      noise_q <= '0;
      tap_q   <= '0;
    end else begin
      done_o <= 1'b0;
      tap_q  <= tap_i;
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
            state_q <= (iter_q == IterW'(SOLVE_ITERATIONS - 1)) ? SolveDfe : SolveDfeSpan;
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
        noise_q <= noise_i;
      end
    end
  end

  // Vectors and exponents need no reset, because every solve writes them before it reads them.
  always_ff @(posedge clk_i) begin
    // peak of the identified taps
    if (state_q == SolvePeak && sweep_q && out_q != '0) begin
      bits_q <= bits_q | magnitude(tap_wide);
    end

    // lane results
    if (meta4_q.kind == OpDot) begin
      acc_q <= acc_next;
      if (meta4_q.last && meta4_q.write) begin
        wide_q[meta4_q.dest] <= acc_next;
        bits_q <= bits_q | magnitude(acc_next);
      end
    end
    for (int j = 0; j < Lanes; j++) begin
      if (meta4_q.kind == OpAccum) begin
        wide_q[5'(meta4_q.group[1:0]*Lanes+j)] <= wide_q[5'(meta4_q.group[1:0]*Lanes+j)] +
            lane4_q[j];
      end else if (meta4_q.kind == OpElem) begin
        wide_q[5'(meta4_q.group[1:0]*Lanes+j)] <= lane4_q[j];
      end
    end
    if (meta4_q.kind == OpElem) begin
      bits_q <= bits_q | lane_bits;
    end

    // autocorrelation window, one identified tap per four cycles
    if (state_q == SolveAuto && sweep_q && group_q == 3'(Groups - 1) &&
        out_q < StepW'(ID_LAGS)) begin
      window_q[0] <= tap_norm;
      for (int i = 1; i < FFE_TAPS; i++) begin
        window_q[i] <= window_q[i-1];
      end
      if (out_q < StepW'(SOLVE_SPAN)) span_q[out_q[5:0]] <= tap_norm;
    end

    // normalization of wide_q into a vector, eight entries a cycle
    if (sweep_q) begin
      for (int j = 0; j < Lanes; j++) begin
        unique case (state_q)
          SolveNormAuto: auto_q[k[j]] <= RW'(normalize(wide_q[k[j]], norm_shift, EW'(RW)));
          SolveNormSpan, SolveNormProduct:
          ap_q[k[j]] <= W'(normalize(wide_q[k[j]], norm_shift, EW'(W)));
          SolveNormX: x_q[k[j]] <= W'(normalize(wide_q[k[j]], norm_shift, EW'(W)));
          SolveNormR: r_q[k[j]] <= W'(normalize(wide_q[k[j]], norm_shift, EW'(W)));
          SolveNormP: p_q[k[j]] <= W'(normalize(wide_q[k[j]], norm_shift, EW'(W)));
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

    // output conversion, one tap a cycle
    if (state_q == SolveOut && sweep_q) begin
      if (out_q < StepW'(FFE_TAPS)) begin
        ffe_o[out_q[4:0]] <= FFE_COEF_W'(convert(out_value, out_amount, EW'(FFE_COEF_W)));
      end else begin
        dfe_o[5'(out_q-StepW'(FFE_TAPS))] <=
            THP_COEF_W'(convert(out_value, out_amount, EW'(THP_COEF_W)));
      end
    end

    // phase starts and ends
    if (start_i && state_q == SolveIdle) begin
      bits_q <= '0;
    end
    if (finish) begin
      unique case (state_q)
        SolvePeak: begin
          exp_g_q  <= TapExp + lead(bits_q) + EW'(2 - W);
          wide_q   <= '{default: '0};
          window_q <= '{default: '0};
        end
        SolveAuto: exp_wide_q <= 2 * exp_g_q;
        SolveNoise: begin
          wide_q[0] <= auto_zero;
          bits_q <= magnitude(auto_zero);
        end
        SolveNormAuto: exp_auto_q <= exp_wide_q + norm_shift;
        SolveInit: begin
          for (int i = 0; i < FFE_TAPS; i++) begin
            r_q[i] <= span_q[ID_PRE-i];
            p_q[i] <= span_q[ID_PRE-i];
            x_q[i] <= '0;
          end
          exp_r_q <= exp_g_q;
          exp_p_q <= exp_g_q;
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
          alpha_q <= quo_ok ? quo_q : '0;
          exp_alpha_q <= quo_ok ? quo_exp : ZeroExp;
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
          beta_q <= quo_ok ? quo_q : '0;
          exp_beta_q <= quo_ok ? quo_exp : ZeroExp;
          rr_q <= rr_new_q;
          exp_rr_q <= exp_rr_new_q;
          bits_q <= '0;
        end
        SolveUpdateP: exp_wide_q <= elem_units;
        SolveNormP: begin
          exp_p_q <= exp_wide_q + norm_shift;
          bits_q <= '0;
          exp_wide_q <= (iter_q == IterW'(SOLVE_ITERATIONS - 1)) ? exp_g_q + exp_x_q :
              exp_g_q + exp_wide_q + norm_shift;
        end
        default: ;
      endcase
    end
  end

  // OUTPUTS
  assign index_o = slot;
  assign busy_o = state_q != SolveIdle;
  // The identified taps may change once the solver has read them.
  assign reading_o = state_q inside {SolvePeak, SolveAuto};

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_busy_known, {busy_o, reading_o})
  `ABT_ASSERT_KNOWN(a_done_known, done_o)
  `ABT_ASSERT_IMPLY(a_start_when_idle, start_i, !busy_o)
  `ABT_ASSERT_IMPLY(a_positive_squares, state_q == SolveDotStart && finish, acc_q >= 0)

endmodule

// Operand selection of the equalizer start's solver, one operation of eight lanes a cycle.
module abt_rxeq_solve_operands
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_solve_pkg::*;
(
    input  solve_state_e                 state_i,
    input  logic                         sweep_i,
    input  logic         [   DEST_W-1:0] dest_i,
    input  logic                         dest_zero_i,
    input  logic         [  GROUP_W-1:0] group_i,
    input  logic                         last_i,
    input  logic signed  [  SOLVE_W-1:0] span_i          [SOLVE_SPAN],
    input  logic signed  [SOLVE_R_W-1:0] auto_i          [  FFE_TAPS],
    input  logic signed  [  SOLVE_W-1:0] x_i             [  FFE_TAPS],
    input  logic signed  [  SOLVE_W-1:0] r_i             [  FFE_TAPS],
    input  logic signed  [  SOLVE_W-1:0] p_i             [  FFE_TAPS],
    input  logic signed  [  SOLVE_W-1:0] ap_i            [  FFE_TAPS],
    input  logic         [  SOLVE_W-2:0] alpha_i,
    input  logic         [  SOLVE_W-2:0] beta_i,
    input  exp_t                         elem_shift_i,
    input  exp_t                         elem_shift_add_i,
    input  exp_t                         span_shift_i,
    output op_t                          issue_o,
    output logic signed  [SOLVE_R_W-1:0] opa_o           [     LANES],
    output logic signed  [  SOLVE_W-1:0] opb_o           [     LANES],
    output logic signed  [  SOLVE_W-1:0] addend_o        [     LANES]
);

  // VECTOR ENTRIES OF THE GROUP
  logic [DEST_W-1:0] k[LANES];
  logic [DEST_W-1:0] dfe_index[LANES];
  logic [GROUP_W-1:0] span_group;
  logic span_part;

  assign span_group = group_i - GROUP_W'(GROUPS);
  assign span_part  = group_i >= GROUP_W'(GROUPS);

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      k[j] = DEST_W'(group_i[1:0] * LANES + j);
      dfe_index[j] = DEST_W'(span_group) * DEST_W'(LANES) + DEST_W'(j);
    end
  end

  // LAG WINDOW
  // Every read of R or G takes eight consecutive lags, so one shifter serves all lanes in
  // place of a full select per lane. R is mirrored into lags -31 to 31. In the DFE span
  // the lanes take the window in falling order.
  logic use_auto;
  logic descending;
  logic [BASE_W-1:0] base;
  logic signed [SOLVE_R_W-1:0] lags[LAG_COUNT];
  logic signed [SOLVE_R_W-1:0] level[BASE_W+1][LAG_COUNT];
  logic signed [SOLVE_R_W-1:0] lag_window[LANES];

  always_comb begin
    use_auto   = state_i == SolveProduct && !span_part;
    descending = state_i != SolveProduct;
    if (state_i != SolveProduct) begin
      base = BASE_W'(dest_i) + BASE_W'(FFE_TAPS - LANES + 1) - BASE_W'(group_i[1:0]) * BASE_W'(LANES);
    end else if (span_part) begin
      base = BASE_W'(span_group) * BASE_W'(LANES) + BASE_W'(FFE_TAPS) - BASE_W'(dest_i);
    end else begin
      base = BASE_W'(group_i[1:0]) * BASE_W'(LANES) + BASE_W'(FFE_TAPS - 1) - BASE_W'(dest_i);
    end

    for (int i = 0; i < LAG_COUNT; i++) begin
      if (use_auto) begin
        lags[i] = auto_i[(i>=FFE_TAPS-1)?i-(FFE_TAPS-1) : (FFE_TAPS-1)-i];
      end else if (i < SOLVE_SPAN) begin
        lags[i] = SOLVE_R_W'(span_i[i]);
      end else begin
        lags[i] = '0;
      end
    end

    // Largest step first, so that each level keeps only the entries still reachable.
    level[BASE_W] = lags;
    for (int s = BASE_W - 1; s >= 0; s--) begin
      for (int i = 0; i < LAG_COUNT; i++) begin
        if (!base[s]) level[s][i] = level[s+1][i];
        else if (i + (1 << s) < LAG_COUNT) level[s][i] = level[s+1][i+(1<<s)];
        else level[s][i] = '0;
      end
    end

    for (int j = 0; j < LANES; j++) begin
      lag_window[j] = descending ? level[0][LANES-1-j] : level[0][j];
    end
  end

  // ISSUE
  always_comb begin
    issue_o = '0;
    issue_o.group = group_i;
    issue_o.dest = dest_i;
    issue_o.first = group_i == '0;
    issue_o.last = last_i;
    for (int j = 0; j < LANES; j++) begin
      opa_o[j] = '0;
      opb_o[j] = '0;
      addend_o[j] = '0;
    end

    if (sweep_i) begin
      unique case (state_i)
        // The autocorrelation window is held in the A p vector, which is free until the
        // first span product.
        SolveAuto: begin
          issue_o.kind = dest_zero_i ? OpNone : OpAccum;
          for (int j = 0; j < LANES; j++) begin
            opa_o[j] = SOLVE_R_W'(ap_i[0]);
            opb_o[j] = ap_i[k[j]];
          end
        end
        SolveDotStart, SolveDotResidual: begin
          issue_o.kind = OpDot;
          for (int j = 0; j < LANES; j++) begin
            opa_o[j] = SOLVE_R_W'(r_i[k[j]]);
            opb_o[j] = r_i[k[j]];
          end
        end
        SolveDotCurve: begin
          issue_o.kind = OpDot;
          for (int j = 0; j < LANES; j++) begin
            opa_o[j] = SOLVE_R_W'(p_i[k[j]]);
            opb_o[j] = ap_i[k[j]];
          end
        end
        SolveDfeSpan, SolveDfe: begin
          issue_o.kind  = OpDot;
          issue_o.write = 1'b1;
          for (int j = 0; j < LANES; j++) begin
            opa_o[j] = lag_window[j];
            opb_o[j] = (state_i == SolveDfe) ? x_i[k[j]] : p_i[k[j]];
          end
        end
        SolveProduct: begin
          issue_o.kind  = OpDot;
          issue_o.write = 1'b1;
          if (span_part) begin
            // DFE span: G(i - o) times the span product of DFE tap i
            issue_o.negate = 1'b1;
            issue_o.shift  = span_shift_i;
            for (int j = 0; j < LANES; j++) begin
              opa_o[j] = lag_window[j];
              opb_o[j] = ap_i[dfe_index[j]];
            end
          end else begin
            for (int j = 0; j < LANES; j++) begin
              opa_o[j] = lag_window[j];
              opb_o[j] = p_i[k[j]];
            end
          end
        end
        SolveUpdateX, SolveUpdateR, SolveUpdateP: begin
          issue_o.kind = OpElem;
          issue_o.shift = elem_shift_i;
          issue_o.shift_add = elem_shift_add_i;
          issue_o.negate = state_i == SolveUpdateR;
          for (int j = 0; j < LANES; j++) begin
            unique case (state_i)
              SolveUpdateX: begin
                opa_o[j] = SOLVE_R_W'({1'b0, alpha_i});
                opb_o[j] = p_i[k[j]];
                addend_o[j] = x_i[k[j]];
              end
              SolveUpdateR: begin
                opa_o[j] = SOLVE_R_W'({1'b0, alpha_i});
                opb_o[j] = ap_i[k[j]];
                addend_o[j] = r_i[k[j]];
              end
              default: begin
                opa_o[j] = SOLVE_R_W'({1'b0, beta_i});
                opb_o[j] = p_i[k[j]];
                addend_o[j] = r_i[k[j]];
              end
            endcase
          end
        end
        default: ;
      endcase
    end
  end

endmodule

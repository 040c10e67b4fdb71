// Eight multiplier lanes of the equalizer start's solver, with their sum and elementwise stages.
module abt_rxeq_solve_lanes
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
  import abt_rxeq_solve_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  op_t                           issue_i,
    input  logic signed [  SOLVE_R_W-1:0] opa_i    [LANES],
    input  logic signed [    SOLVE_W-1:0] opb_i    [LANES],
    input  logic signed [    SOLVE_W-1:0] addend_i [LANES],
    output op_t                           lane_op_o,
    output logic signed [SOLVE_ACC_W-1:0] lane_o   [LANES],
    output op_t                           sum_op_o,
    output logic signed [SOLVE_ACC_W-1:0] sum_o
);

  `include "abt_assert.svh"

  localparam int HalfW = PROD_W + 2;

  // OPERATION
  op_t meta1_q;
  op_t meta2_q;
  op_t meta3_q;
  op_t meta4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      meta2_q <= '0;
      meta3_q <= '0;
      meta4_q <= '0;
    end else begin
      meta1_q <= issue_i;
      meta2_q <= meta1_q;
      meta3_q <= meta2_q;
      meta4_q <= meta3_q;
    end
  end

  // DATA
  // A lane result takes its scaling and its sum in one stage, a cycle ahead of the dot sum,
  // which needs two. The drain of an operation phase still waits for the dot sum.
  logic signed [SOLVE_R_W-1:0] opa_q[LANES];
  logic signed [SOLVE_W-1:0] opb_q[LANES];
  logic signed [SOLVE_W-1:0] addend1_q[LANES];
  logic signed [PROD_W-1:0] prod_q[LANES];
  logic signed [SOLVE_W-1:0] addend2_q[LANES];
  logic signed [HalfW-1:0] half_q[2];
  logic signed [LANE_W-1:0] lane3_q[LANES];
  logic signed [SOLVE_ACC_W-1:0] sum4_q;
  logic signed [LANE_W-1:0] product[LANES];
  logic signed [LANE_W-1:0] addend[LANES];
  logic signed [SOLVE_ACC_W-1:0] sum3;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      product[j] = scale_lane(LANE_W'(prod_q[j]), meta2_q.shift);
      addend[j]  = scale_lane(LANE_W'(addend2_q[j]), meta2_q.shift_add);
    end
  end

  assign sum3 = scale(SOLVE_ACC_W'(half_q[0]) + SOLVE_ACC_W'(half_q[1]), meta3_q.shift);

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LANES; j++) begin
      // operands
      opa_q[j] <= opa_i[j];
      opb_q[j] <= opb_i[j];
      addend1_q[j] <= addend_i[j];

      // products
      prod_q[j] <= opa_q[j] * opb_q[j];
      addend2_q[j] <= addend1_q[j];

      // lane results
      if (meta2_q.kind == OpElem) begin
        lane3_q[j] <= meta2_q.negate ? addend[j] - product[j] : addend[j] + product[j];
      end else begin
        lane3_q[j] <= product[j];
      end
    end

    // dot sums
    for (int h = 0; h < 2; h++) begin
      half_q[h] <= (HalfW'(prod_q[4*h]) + HalfW'(prod_q[4*h+1])) +
          (HalfW'(prod_q[4*h+2]) + HalfW'(prod_q[4*h+3]));
    end
    sum4_q <= meta3_q.negate ? -sum3 : sum3;
  end

  // OUTPUTS
  assign lane_op_o = meta3_q;
  assign sum_op_o  = meta4_q;
  assign sum_o     = sum4_q;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_o[j] = SOLVE_ACC_W'(lane3_q[j]);
    end
  end

  // ASSERTIONS
  // The units of an elementwise update keep both of its terms within the lane width.
  logic elem_in_range;

  assign elem_in_range = meta2_q.shift <= exp_t'(ELEM_HEADROOM - PROD_TOP) &&
      meta2_q.shift_add <= exp_t'(ELEM_HEADROOM - SOLVE_W + 1);

  `ABT_ASSERT_KNOWN(a_op_known, {meta3_q.kind, meta4_q.kind})
  `ABT_ASSERT_IMPLY(a_elem_in_range, meta2_q.kind == OpElem, elem_in_range)

endmodule

// Concurrent assertion macros shared by every module.
`ifndef ABT_ASSERT_SVH
`define ABT_ASSERT_SVH

`ifndef SYNTHESIS
`define ABT_ASSERTIONS_ON
`endif

`ifdef ABT_ASSERTIONS_ON

// Property holds on every clock edge outside reset
`define ABT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal carries no X or Z outside reset
`define ABT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Antecedent implies consequent in the same cycle
`define ABT_ASSERT_IMPLY(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |-> (cons)) \
    else $error("%m: assertion %s failed", `"name`");

// Antecedent implies consequent one cycle later
`ifdef VERILATOR
// Under Verilator disable iff is sampled at the clock edge only, so a reset pulse between two
// edges would not stop an attempt in flight. The flag marks a reset since the last edge. It
// belongs to the assertion, not to the design, so its lines are not counted as coverage.
`define ABT_ASSERT_NEXT(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  logic name``_reset_q; \
  always_ff @(posedge clk or negedge rst_n) begin \
    /* verilator coverage_block_off */ \
    if (!(rst_n)) begin \
      name``_reset_q <= 1'b1; \
    end else begin \
      name``_reset_q <= 1'b0; \
    end \
  end \
  name : assert property (@(posedge clk) disable iff (!(rst_n) || name``_reset_q) \
    (ante) |=> (cons)) \
    else $error("%m: assertion %s failed", `"name`");
`else
`define ABT_ASSERT_NEXT(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |=> (cons)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

// At most one bit set
`define ABT_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("%m: %s is not one-hot", `"sig`");

// Cover point
`define ABT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time parameter check, named when a scope holds more than one
`define ABT_STATIC_ASSERT(cond, msg, name = gen_static_assert_failed) \
  if (!(cond)) begin : name \
    $error(msg); \
  end

`else

`define ABT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define ABT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define ABT_ASSERT_IMPLY(name, ante, cons, clk = clk_i, rst_n = rst_ni)
`define ABT_ASSERT_NEXT(name, ante, cons, clk = clk_i, rst_n = rst_ni)
`define ABT_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define ABT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define ABT_STATIC_ASSERT(cond, msg, name = gen_static_assert_failed)

`endif

`endif

// Top-level bench around the synthesized netlist. The gate-level target writes the list that
// adds the netlist and the cell models to this one.
+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/rxeq/abt_rxeq_pkg.sv

// macro models
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeram7_256x34.sv

// bench
dv/tb/abt_tb_if.sv
dv/tb/abt_rand_pkg.sv
dv/tb/abt_tb_pkg.sv
dv/tests/abt_top_tests.sv
+define+ABT_TOP_TESTS=abt_top_tests_pkg
+define+ABT_GATE_LEVEL
dv/tb/tb_abt_top.sv

-f rtl/abt_sim.f
dv/tb/abt_tb_if.sv
dv/tb/abt_rand_pkg.sv
dv/tb/abt_tb_pkg.sv
dv/tests/abt_top_tests.sv
dv/tests/abt_top_corner_tests.sv
dv/tests/abt_top_spec_tests.sv
+define+ABT_TOP_TESTS=abt_top_spec_tests_pkg
dv/tb/tb_abt_top.sv

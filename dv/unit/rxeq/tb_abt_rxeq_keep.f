+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_clk_gate.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/rxeq/abt_rxeq_pkg.sv
rtl/rxeq/abt_rxeq_ffe.sv
rtl/rxeq/abt_rxeq_dfe.sv
rtl/rxeq/abt_rxeq_mse.sv
rtl/rxeq/abt_rxeq_lock.sv
rtl/rxeq/abt_rxeq_ident.sv
rtl/rxeq/abt_rxeq_solve_pkg.sv
rtl/rxeq/abt_rxeq_solve_operands.sv
rtl/rxeq/abt_rxeq_solve_lanes.sv
rtl/rxeq/abt_rxeq_solve.sv
rtl/rxeq/abt_rxeq_start.sv
rtl/rxeq/abt_rxeq.sv
dv/tb/abt_rand_pkg.sv
dv/unit/rxeq/tb_abt_rxeq_keep.sv

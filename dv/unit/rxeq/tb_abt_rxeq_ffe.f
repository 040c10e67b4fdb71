+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_clk_gate.sv
rtl/rxeq/abt_rxeq_pkg.sv
rtl/rxeq/abt_rxeq_ffe.sv
dv/tb/abt_rand_pkg.sv
dv/unit/rxeq/tb_abt_rxeq_ffe.sv

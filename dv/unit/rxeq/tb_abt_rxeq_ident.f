+incdir+rtl/include
dv/unit/rxeq/abt_rxeq_vectors_pkg.sv
rtl/pkg/abt_pkg.sv
rtl/common/abt_clk_gate.sv
rtl/rxeq/abt_rxeq_pkg.sv
rtl/rxeq/abt_rxeq_ident.sv
dv/unit/rxeq/tb_abt_rxeq_ident.sv

+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_clk_gate.sv
rtl/rxeq/abt_rxeq_pkg.sv
rtl/rxeq/abt_rxeq_ident.sv
dv/unit/rxeq/tb_abt_rxeq_ident.sv

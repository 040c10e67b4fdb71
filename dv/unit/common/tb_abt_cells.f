+incdir+rtl/include
rtl/common/abt_sync.sv
rtl/common/abt_rst_sync.sv
rtl/common/abt_clk_gate.sv
dv/tb/abt_rand_pkg.sv
dv/unit/common/tb_abt_cells.sv

+incdir+rtl/include
rtl/common/abt_ram_1r1w.sv
rtl/common/abt_clk_gate.sv
rtl/common/abt_ram_1p.sv
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeram7_256x34.sv
dv/tb/abt_rand_pkg.sv
dv/unit/common/abt_ram_1r1w_check.sv
dv/unit/common/abt_ram_1p_check.sv
dv/unit/common/tb_abt_ram.sv

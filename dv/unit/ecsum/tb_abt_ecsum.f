+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_clk_gate.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/xform/abt_xform_tables_pkg.sv
rtl/xform/abt_xform_pkg.sv
rtl/ecsum/abt_ecsum.sv
dv/tb/abt_rand_pkg.sv
dv/unit/ecsum/tb_abt_ecsum.sv

+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/conv/abt_conv.sv
dv/tb/abt_rand_pkg.sv
dv/unit/conv/tb_abt_conv.sv

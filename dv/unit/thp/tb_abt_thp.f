+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/thp/abt_thp.sv
dv/tb/abt_rand_pkg.sv
dv/unit/thp/tb_abt_thp.sv

+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/timing/abt_timing.sv
dv/tb/abt_rand_pkg.sv
dv/unit/timing/tb_abt_timing_modes.sv

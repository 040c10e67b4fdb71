+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/seq/abt_seq_timebase.sv
rtl/seq/abt_seq_freeze.sv
rtl/seq/abt_seq_ctl.sv
rtl/seq/abt_seq.sv
dv/tb/abt_rand_pkg.sv
dv/unit/seq/tb_abt_seq.sv

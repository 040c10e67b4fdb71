+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_sync.sv
rtl/common/abt_rst_sync.sv
rtl/regs/abt_regs_pkg.sv
rtl/regs/abt_regs_file.sv
rtl/regs/abt_regs.sv
dv/tb/abt_rand_pkg.sv
dv/unit/regs/tb_abt_regs.sv

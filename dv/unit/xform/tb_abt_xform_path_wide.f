+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/abt_clk_gate.sv
rtl/xform/abt_xform_tables_pkg.sv
rtl/xform/abt_xform_pkg.sv
rtl/xform/abt_xform_bf.sv
rtl/xform/abt_xform_rot8.sv
rtl/xform/abt_xform_twiddle.sv
rtl/xform/abt_xform_core.sv
rtl/xform/abt_xform_pair.sv
rtl/xform/abt_xform_path.sv
dv/unit/xform/tb_abt_xform_path.sv
dv/unit/xform/tb_abt_xform_path_wide.sv

-f dv/unit/xform/tb_abt_xform_path.f
dv/unit/xform/tb_abt_xform_path_wide.sv

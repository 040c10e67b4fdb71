-f dv/unit/thp/tb_abt_thp.f
formal/thp/abt_thp_props.sv
formal/thp/abt_thp_bind.sv

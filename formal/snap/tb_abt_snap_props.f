-f dv/unit/snap/tb_abt_snap.f
formal/snap/abt_snap_props.sv
formal/snap/abt_snap_cap_props.sv
formal/snap/abt_snap_bind.sv

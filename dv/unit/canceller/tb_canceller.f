+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/abt_clk_gate.sv
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/xform/abt_xform_tables_pkg.sv
rtl/xform/abt_xform_pkg.sv
rtl/fbank/abt_canc_pkg.sv
rtl/fbank/abt_fbank_out.sv
rtl/fbank/abt_fbank.sv
rtl/rxeq/abt_rxeq_pkg.sv
rtl/update/abt_recip_seed_pkg.sv
rtl/update/abt_update_rot.sv
rtl/update/abt_update_norm.sv
rtl/update/abt_update_snap.sv
rtl/update/abt_update_grad.sv
rtl/update/abt_update_launch.sv
rtl/update/abt_update.sv
dv/unit/canceller/tb_canceller.sv

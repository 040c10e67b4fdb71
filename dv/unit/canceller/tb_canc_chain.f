+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/abt_clk_gate.sv
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/xform/abt_xform_tables_pkg.sv
rtl/xform/abt_xform_pkg.sv
rtl/xform/abt_xform_bf.sv
rtl/xform/abt_xform_rot8.sv
rtl/xform/abt_xform_twiddle.sv
rtl/xform/abt_xform_core.sv
rtl/xform/abt_xform_pair.sv
rtl/xform/abt_xform_path.sv
rtl/xform/abt_xform_txstage.sv
rtl/xform/abt_xform_errstage.sv
rtl/xform/abt_xform_conbuf.sv
rtl/xform/abt_xform.sv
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
rtl/ecsum/abt_ecsum.sv
rtl/common/abt_ram_1p.sv
rtl/common/models/fakeram7_256x34.sv
rtl/snap/abt_snap_pkg.sv
rtl/snap/abt_snap_crc.sv
rtl/snap/abt_snap_jobs.sv
rtl/snap/abt_snap_capture.sv
rtl/snap/abt_snap_verify.sv
rtl/snap/abt_snap_load.sv
rtl/snap/abt_snap.sv
dv/unit/canceller/tb_canc_chain.sv

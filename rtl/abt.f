// Synthesizable design, in compile order. Paths are relative to the repository root.
+incdir+rtl/include

// pkg
rtl/pkg/abt_pkg.sv

// common
rtl/common/abt_sync.sv
rtl/common/abt_rst_sync.sv
rtl/common/abt_clk_gate.sv
rtl/common/abt_ram_1r1w.sv
rtl/common/abt_ram_1p.sv

// regs
rtl/regs/abt_regs_pkg.sv
rtl/regs/abt_regs_file.sv
rtl/regs/abt_regs.sv

// conv
rtl/conv/abt_conv.sv

// thp
rtl/thp/abt_thp.sv

// xform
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

// fbank
rtl/fbank/abt_canc_pkg.sv
rtl/fbank/abt_fbank_out.sv
rtl/fbank/abt_fbank.sv

// update, which reads the FFE main tap
rtl/rxeq/abt_rxeq_pkg.sv
rtl/update/abt_recip_seed_pkg.sv
rtl/update/abt_update_rot.sv
rtl/update/abt_update_norm.sv
rtl/update/abt_update_snap.sv
rtl/update/abt_update_grad.sv
rtl/update/abt_update_launch.sv
rtl/update/abt_update.sv

// ecsum
rtl/ecsum/abt_ecsum.sv

// rxeq
rtl/rxeq/abt_rxeq_ffe.sv
rtl/rxeq/abt_rxeq_dfe.sv
rtl/rxeq/abt_rxeq_mse.sv
rtl/rxeq/abt_rxeq_lock.sv
rtl/rxeq/abt_rxeq_ident.sv
rtl/rxeq/abt_rxeq_solve_pkg.sv
rtl/rxeq/abt_rxeq_solve_operands.sv
rtl/rxeq/abt_rxeq_solve_lanes.sv
rtl/rxeq/abt_rxeq_solve.sv
rtl/rxeq/abt_rxeq_start.sv
rtl/rxeq/abt_rxeq.sv

// timing
rtl/timing/abt_timing.sv

// deskew
rtl/deskew/abt_deskew.sv

// snap
rtl/snap/abt_snap_pkg.sv
rtl/snap/abt_snap_crc.sv
rtl/snap/abt_snap_jobs.sv
rtl/snap/abt_snap_capture.sv
rtl/snap/abt_snap_verify.sv
rtl/snap/abt_snap_load.sv
rtl/snap/abt_snap.sv

// seq
rtl/seq/abt_seq_timebase.sv
rtl/seq/abt_seq_freeze.sv
rtl/seq/abt_seq_ctl.sv
rtl/seq/abt_seq.sv

// top
rtl/abt_top.sv

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DSNAP_FV_CAPTURE -DSNAP_FV_CAPTURE_CRC -DSNAP_FV_FREE_RAM -I. abt_pkg.sv abt_canc_pkg.sv abt_snap_pkg.sv abt_snap_crc.sv abt_snap_jobs.sv abt_snap_capture.sv abt_snap_verify.sv abt_snap_load.sv abt_snap.sv abt_ram_1p_fv.sv abt_snap_props.sv abt_snap_cap_props.sv abt_snap_bind.sv abt_snap_fv.sv --top abt_snap_fv
prep -top abt_snap_fv
flatten
memory_map
techmap
opt -fast
setundef -anyseq

[files]
rtl/pkg/abt_pkg.sv
rtl/include/abt_assert.svh
rtl/fbank/abt_canc_pkg.sv
rtl/snap/abt_snap_pkg.sv
rtl/snap/abt_snap_crc.sv
rtl/snap/abt_snap_jobs.sv
rtl/snap/abt_snap_capture.sv
rtl/snap/abt_snap_verify.sv
rtl/snap/abt_snap_load.sv
rtl/snap/abt_snap.sv
formal/snap/abt_ram_1p_fv.sv
formal/snap/abt_snap_props.sv
formal/snap/abt_snap_cap_props.sv
formal/snap/abt_snap_bind.sv
formal/snap/abt_snap_fv.sv

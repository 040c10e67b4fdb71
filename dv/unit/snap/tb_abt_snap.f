+incdir+rtl/include
rtl/pkg/abt_pkg.sv
rtl/common/abt_ram_1p.sv
rtl/common/models/fakeram7_256x34.sv
rtl/fbank/abt_canc_pkg.sv
rtl/snap/abt_snap_pkg.sv
rtl/snap/abt_snap_crc.sv
rtl/snap/abt_snap_jobs.sv
rtl/snap/abt_snap_capture.sv
rtl/snap/abt_snap_verify.sv
rtl/snap/abt_snap_load.sv
rtl/snap/abt_snap.sv
dv/tb/abt_rand_pkg.sv
dv/unit/snap/tb_abt_snap.sv

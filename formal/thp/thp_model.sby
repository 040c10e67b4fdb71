[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DTHP_FV_MODEL -I. abt_pkg.sv abt_thp.sv abt_thp_props.sv abt_thp_bind.sv abt_thp_fv.sv --top abt_thp_fv
prep -top abt_thp_fv

[files]
rtl/pkg/abt_pkg.sv
rtl/thp/abt_thp.sv
rtl/include/abt_assert.svh
formal/thp/abt_thp_props.sv
formal/thp/abt_thp_bind.sv
formal/thp/abt_thp_fv.sv

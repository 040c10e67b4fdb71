# Run as: yosys -c syn/multipliers.tcl from the repository root, with RTL_F, TOP, CELL_LIBS and
# OUT in the environment. Writes the word-level design as JSON for area_report.py.
yosys -import

foreach lib $::env(CELL_LIBS) {
  read_liberty -lib $lib
}

# Keep every instance apart so that products can be counted per unit.
read_slang -f $::env(RTL_F) --top $::env(TOP) --keep-hierarchy
hierarchy -top $::env(TOP)
yosys proc
opt
wreduce
alumacc
opt_clean
write_json $::env(OUT)

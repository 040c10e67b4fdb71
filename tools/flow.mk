# Commands of the simulator, synthesis, router and equivalence checker, included by the Makefile.

# SIMULATION
# The test runner fills in the fields in braces for each test. Sources without a time unit
# get 1ns/1ps.
SIM = poppy sim -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps \
	--cache {workdir}/cache {plusargs}

# Random two-state start of the design under test, named @random_init[:module] in the test
# list. The runner fills in {seed} and {module}.
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# ELABORATION CHECKS
# Chip rules refuse undriven and multiply driven nets and loops, and --no-latches refuses
# every latch outside the clock-gate wrapper.
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE) \
	$(addprefix --ours ,$(MODELS)) -f $(RTL_F)

# SYNTHESIS
# The first Liberty file sets the time unit, so the macros' files, in ns, come last. The script
# writes the netlist, units.tsv, timing.rpt and paths.rpt into SYNTH_DIR.
SYNTH = TOP=$(TOP) RTL_F=$(RTL_F) SDC=$(SDC) OUT=$(SYNTH_DIR) THREADS=$(THREADS) \
	UNITS='$(UNITS)' LIBS='$(CELL_LIBS) $(MACRO_LIBS)' DONT_USE='$(DONT_USE)' \
	gatesyn tools/synth.tcl

# PLACE AND ROUTE
# Takes the place of openroad in the stock flow.
PNR = /usr/local/bin/laypnr

# EQUIVALENCE
EQ = eqcheck

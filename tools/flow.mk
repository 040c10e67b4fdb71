# Commands of the simulator, synthesis, router and equivalence checker, included by the Makefile.

# SIMULATION
# The test runner fills in the fields in braces for each test. Sources without a time unit
# get 1ns/1ps.
SIM = poppy sim -f {filelist} --top {top} --seed {seed} --timescale 1ns/1ps \
	--cache {workdir}/cache {plusargs}

# Random two-state start of the design under test, named @random_init[:module] in the test
# list. The runner fills in {seed} and {module}.
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}

# GATE-LEVEL SIMULATION
# The kit's cell models run without their specify blocks, so every cell acts at once and the
# flops start at X.
GLS_SIM = $(SIM) -nospecify

# ELABORATION CHECKS
# Chip rules refuse undriven and multiply driven nets and loops, and --no-latches refuses
# every latch outside the clock-gate wrapper.
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE) \
	$(addprefix --ours ,$(MODELS)) -f $(RTL_F)

# SYNTHESIS
# The first Liberty file sets the time unit, so the macros' files, in ns, come last. The script
# writes the netlist, units.tsv, timing.rpt, paths.rpt and recovery.rpt into SYNTH_DIR, and the
# inner stages into STAGES where that is set.
SYNTH = TOP=$(TOP) RTL_F=$(RTL_F) SDC=$(SDC) OUT=$(SYNTH_DIR) THREADS=$(THREADS) STAGES=$(STAGES) \
	UNITS='$(UNITS)' LIBS='$(CELL_LIBS) $(MACRO_LIBS)' DONT_USE='$(DONT_USE)' \
	gatesyn tools/synth.tcl

# PLACE AND ROUTE
# Takes the place of openroad in the stock flow.
PNR = /usr/local/bin/laypnr

# EQUIVALENCE
# The reference is the RTL of one unit as word-level cells, with the macros and the clock-gate
# cell as boxes. The checker refuses inputs in its own folder, so the reference, the routed
# netlist and the synthesis stages that guide the search lie in EQ_DIR/in.
EQ_REF = gatesyn ref --top $(TOP) $(addprefix --lib ,$(CELL_LIBS) $(MACRO_LIBS)) \
	--findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v -f $(RTL_F)

# An x of the reference must be matched for every value it can take.
EQ_GOLDEN_X = free

# Every clock port of the unit is listed. With the APB clock beside clk_i the pulse and
# crossing guard is off, so crossings are not checked here.
EQ_CLOCKS = $$(for clock in clk_i pclk_i; do grep -qw "input $$clock;" $(EQ_DIR)/in/ref.v && echo "'$$clock'"; done | paste -sd,)
EQ_JOB = clocks=$(EQ_CLOCKS); printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(TOP)'" \
	"verilog_design2_top: '$(TOP)'" \
	"liberty_files: [$$(printf "'%s'," $(CELL_LIBS) $(MACRO_LIBS) | sed 's/,$$//')]" \
	"mode: replace" \
	"golden_x: $(EQ_GOLDEN_X)" \
	"coarse_cells: true" \
	"clock: [$$clocks]" \
	"hints: ['in/stages']" \
	"threads: $(THREADS)" \
	"budget_wall_s: $(EQ_BUDGET)" \
	"report_json: 'report.json'" \
	"log_file: 'eq.log'" \
	"$$(case $$clocks in *,*) echo "control_rule: off";; esac)" > $(EQ_DIR)/job.yaml
EQ_BUDGET ?= 3600
EQ = cd $$(realpath $(EQ_DIR)) && eqcheck --config job.yaml

SHELL := bash

TOP := abt_top
RTL_F := rtl/abt.f
SIM_F := rtl/abt_sim.f
MODELS := $(sort $(wildcard rtl/common/models/*.sv))
CLOCK_GATE := abt_clk_gate
SDC := syn/abt_top.sdc
BUILD := build
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
# Instances u_<unit> of modules abt_<unit>, kept apart in synthesis and reported one by one
UNITS := regs seq conv thp xform fbank update ecsum rxeq timing deskew snap

PYTHON ?= python3
JOBS ?= $(shell nproc)
THREADS ?= 2

# ASAP7 LIBRARIES
FLOW_HOME ?= /opt/orfs/flow
LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_LIBS := $(addprefix $(LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACROS := fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x34
MACRO_LIBS := $(MACROS:%=$(LIB_DIR)/%.lib)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

include tools/flow.mk

.PHONY: lint test regress elab synth gls pnr eq coverage formal mutants clean

lint:
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt \
		-f $(RTL_F) $(addprefix -v ,$(MODELS))
	slang --top $(TOP) -Werror -f lint/slang.f -f $(RTL_F) $(addprefix -v ,$(MODELS))

# The timeout column of a test list bounds a run in the simulator on a quiet machine. It only
# catches a hung simulator, because every bench ends on a cycle watchdog of its own, so the
# runners stretch it by these factors to leave room for a fully loaded machine, and for
# Verilator with coverage counters, which runs several times slower than the simulator.
TIMEOUT_SCALE := 4
COVERAGE_TIMEOUT_SCALE := 12
# Seconds of each test in an earlier make test, which order the runs of a clean tree
TEST_TIMES := dv/test_times.tsv

test:
	$(PYTHON) dv/run_tests.py --list dv/tests.list --known doc/known_issues.rst \
		--out $(BUILD)/test --jobs $(JOBS) --sim '$(SIM)' --timeout-scale $(TIMEOUT_SCALE) \
		--times $(TEST_TIMES) --sim-option 'random_init=$(SIM_RANDOM_INIT)' \
		$(if $(TESTS),--only $(TESTS))

# Link tests of dv/regress.list on seeds 1 to 6, outside CI. They start in list order, seed by
# seed, so that a run cut short has every test on its first seeds.
REGRESS_JOBS ?= 3

regress:
	$(PYTHON) dv/run_tests.py --list dv/regress.list --known doc/known_issues.rst \
		--out $(BUILD)/regress --jobs $(REGRESS_JOBS) --sim '$(SIM)' --list-order \
		--timeout-scale $(TIMEOUT_SCALE) --sim-option 'random_init=$(SIM_RANDOM_INIT)' \
		$(if $(TESTS),--only $(TESTS))

elab:
	$(ELAB)

synth:
	mkdir -p $(SYNTH_DIR)
	rm -f $(addprefix $(SYNTH_DIR)/,$(TOP).v units.tsv timing.rpt paths.rpt recovery.rpt words.json area.rpt)
	$(SYNTH) 2>&1 | tee $(SYNTH_DIR)/synth.log; test $${PIPESTATUS[0]} -eq 0
	RTL_F=$(RTL_F) TOP=$(TOP) OUT=$(SYNTH_DIR)/words.json \
		CELL_LIBS="$(MACRO_LIBS) $(filter %SEQ_RVT_SS_nldm_220123.lib,$(CELL_LIBS))" \
		yosys -q -l $(SYNTH_DIR)/multipliers.log -c syn/multipliers.tcl
	$(PYTHON) syn/area_report.py --json $(SYNTH_DIR)/words.json --netlist $(SYNTH_DIR)/$(TOP).v \
		--units $(SYNTH_DIR)/units.tsv --top $(TOP) --unit u_fbank --unit u_update \
		> $(SYNTH_DIR)/area.tmp
	mv $(SYNTH_DIR)/area.tmp $(SYNTH_DIR)/area.rpt
	cat $(SYNTH_DIR)/area.rpt $(SYNTH_DIR)/timing.rpt

# The synthesized netlist of the whole design runs in the top-level bench from unknown values,
# with the kit's RVT cell models and the macro models of rtl/common/models. The netlist of an
# earlier make synth is taken as it is. GLS_TESTS picks tests of dv/gls.list.
GLS_DIR := $(BUILD)/gls
GLS_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_TESTS ?= gls_x_init_s1
GLS_JOBS ?= 1

gls:
	test -f $(SYNTH_DIR)/$(TOP).v || $(MAKE) synth
	mkdir -p $(GLS_DIR)
	printf '%s\n' -f dv/tb/tb_abt_top_gls.f $(abspath $(SYNTH_DIR)/$(TOP).v) \
		$(addprefix -v ,$(sort $(wildcard $(GLS_CELLS)/*_RVT_*.v)) $(GLS_CELLS)/empty.v) \
		> $(GLS_DIR)/tb_abt_top.f
	$(PYTHON) dv/run_tests.py --list dv/gls.list --known doc/known_issues.rst \
		--out $(GLS_DIR) --jobs $(GLS_JOBS) --sim '$(GLS_SIM)' --only $(GLS_TESTS)

# The whole design is far past the 40,000 cells that one layout run takes, so each unit is
# synthesized alone and laid out from the same settings and constraints. A unit fails on any
# router DRC or antenna fault, negative setup or hold slack at either corner, or a missing
# figure, and its row for the README is written to check.txt.
PNR_UNITS ?= $(UNITS)

# Commit of the RTL that a layout or a proof was made from, marked when rtl/ or the SDC has
# changes that are not committed
RTL_COMMIT = echo "$$(git rev-parse --short=7 HEAD)$$(git status --porcelain -- rtl $(SDC) | grep -q . && echo ' with uncommitted changes')"

pnr: $(PNR_UNITS:%=pnr-%)

pnr-%: TOP = abt_$*
pnr-%: SYNTH_DIR = $(PNR_DIR)/$*/synth
pnr-%: UNITS =
pnr-%: STAGES = $(SYNTH_DIR)/stages
pnr-%:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(RTL_COMMIT) > $(PNR_DIR)/$*/rtl_commit.txt
	$(SYNTH) > $(SYNTH_DIR)/synth.log 2>&1
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		DESIGN_NAME=$(TOP) DESIGN_NICKNAME=$(TOP) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
		OPENROAD_EXE=$(PNR) SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(TOP).v NUM_CORES=$(THREADS)
	$(PYTHON) syn/pnr_check.py --unit $* --logs $(PNR_DIR)/$*/logs/asap7/$(TOP)/base \
		--reports $(PNR_DIR)/$*/reports/asap7/$(TOP)/base > $(PNR_DIR)/$*/check.txt; \
		status=$$?; cat $(PNR_DIR)/$*/check.txt; exit $$status

# Each routed netlist of make pnr is proved equal to the RTL of its unit in this tree, which may
# be newer than the RTL it was laid out from. Both commits, and the RTL files that differ
# between them, are written to compared.txt. The stages that the unit's synthesis wrote guide
# the search.
eq: $(PNR_UNITS:%=eq-%)

eq-%: TOP = abt_$*
eq-%: EQ_DIR = $(PNR_DIR)/$*/eq
eq-%:
	test -f $(PNR_DIR)/$*/results/asap7/$(TOP)/base/6_final.v
	test -f $(PNR_DIR)/$*/synth/stages/ladder.txt
	test -s $(PNR_DIR)/$*/rtl_commit.txt
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	laid=$$(cat $(PNR_DIR)/$*/rtl_commit.txt); \
		printf 'netlist laid out from the RTL of %s\nreference from the RTL of %s\n' \
		"$$laid" "$$($(RTL_COMMIT))" > $(EQ_DIR)/compared.txt; \
		git diff --name-only $${laid%% *} -- rtl >> $(EQ_DIR)/compared.txt
	cat $(EQ_DIR)/compared.txt
	cp $(PNR_DIR)/$*/results/asap7/$(TOP)/base/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(PNR_DIR)/$*/synth/stages $(EQ_DIR)/in/stages
	$(EQ_REF) > $(EQ_DIR)/ref.log 2>&1
	$(EQ_JOB)
	($(EQ)) > $(EQ_DIR)/eq.out 2>&1; status=$$?; tail -n 1 $(EQ_DIR)/eq.out; exit $$status

FORMAL_JOBS ?= 4

formal:
	$(PYTHON) formal/run_formal.py --out $(BUILD)/formal --jobs $(FORMAL_JOBS)

mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv --enabled dv/mutants/enabled.list \
		--list dv/tests.list --known doc/known_issues.rst --out $(BUILD)/mutants --jobs $(JOBS) \
		--sim '$(SIM)' --timeout-scale $(TIMEOUT_SCALE) --sim-option 'random_init=$(SIM_RANDOM_INIT)' \
		$(if $(MUTANTS),--ids $(MUTANTS))

# Every simulation bench of the test list is built once under Verilator with line, branch and
# cover-point counters, and its tests run from that build. The five top-level file lists share
# one build (COVERAGE_SHARED). The census builds abt_top alone and
# runs it for no time, so that lines which no bench reaches still count as missed. The models in
# rtl/common/models stand in for the memory macros and are not counted. JOBS slots are shared
# by the tests and the compile jobs of every build. Only passing tests count, so the tests named
# in the known issues are skipped unless COVERAGE_ALL is set. Their benches are still built.
COVERAGE_MIN := 90
# The model is cut into eight C++ groups so that a large bench compiles in parallel, and code
# that runs once at start-up is compiled without optimization. The rest is built at -O1, which
# compiled the top-level bench in 19 % less CPU time than the default -Os and ran
# top_deskew_50ns_s1 in 29 % less, with the same coverage data.
COVERAGE_VERILATOR := --binary --timing --assert --coverage-line --coverage-user \
	--x-initial unique --timescale 1ns/1ps -Wno-fatal --output-groups 8 -MAKEFLAGS OPT_SLOW=-O0 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
COVERAGE_CENSUS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
COVERAGE_RANDOM_INIT := +verilator+rand+reset+2
# One build of the top-level bench runs the tests of every top-level package.
COVERAGE_SHARED := dv/tb/tb_abt_top_all.f=dv/tb/tb_abt_top.f,dv/tb/tb_abt_top_corner.f,$\
	dv/tb/tb_abt_top_partition.f,dv/tb/tb_abt_top_review.f,dv/tb/tb_abt_top_spec.f

coverage:
	$(PYTHON) dv/run_coverage.py --list dv/tests.list --known doc/known_issues.rst \
		--out $(BUILD)/coverage --jobs $(JOBS) --verilator-options '$(COVERAGE_VERILATOR)' \
		--times $(TEST_TIMES) --times $(BUILD)/test/times.tsv \
		--random-init '$(COVERAGE_RANDOM_INIT)' --census $(SIM_F) $(TOP) \
		--census-options '$(COVERAGE_CENSUS)' --shared-build '$(COVERAGE_SHARED)' \
		--exclude 'rtl/common/models=behavioural models of the memory macros, which stand in for the macros in simulation' \
		--timeout-scale $(COVERAGE_TIMEOUT_SCALE) \
		--minimum $(COVERAGE_MIN) $(if $(COVERAGE_ALL),,--skip-known) $(if $(TESTS),--only $(TESTS))

clean:
	rm -rf $(BUILD)

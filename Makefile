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

.PHONY: lint test elab synth pnr coverage formal mutants model clean

lint:
	verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt \
		-f $(RTL_F) $(addprefix -v ,$(MODELS))
	slang --top $(TOP) -Werror -f lint/slang.f -f $(RTL_F) $(addprefix -v ,$(MODELS))

test:
	$(PYTHON) dv/run_tests.py --list dv/tests.list --known doc/known_issues.rst \
		--out $(BUILD)/test --jobs $(JOBS) --sim '$(SIM)' \
		--sim-option 'random_init=$(SIM_RANDOM_INIT)' $(if $(TESTS),--only $(TESTS))

elab:
	$(ELAB)

synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH) 2>&1 | tee $(SYNTH_DIR)/synth.log; test $${PIPESTATUS[0]} -eq 0
	RTL_F=$(RTL_F) TOP=$(TOP) OUT=$(SYNTH_DIR)/words.json \
		CELL_LIBS="$(MACRO_LIBS) $(filter %SEQ_RVT_SS_nldm_220123.lib,$(CELL_LIBS))" \
		yosys -q -l $(SYNTH_DIR)/multipliers.log -c syn/multipliers.tcl
	$(PYTHON) syn/area_report.py --json $(SYNTH_DIR)/words.json --netlist $(SYNTH_DIR)/$(TOP).v \
		--stat $(SYNTH_DIR)/cells.txt --top $(TOP) --unit u_fbank --unit u_update \
		> $(SYNTH_DIR)/area.tmp
	mv $(SYNTH_DIR)/area.tmp $(SYNTH_DIR)/area.rpt
	cat $(SYNTH_DIR)/area.rpt

pnr: synth
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$(PNR) \
		SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/$(TOP).v NUM_CORES=$(THREADS)

coverage formal mutants model:
	@echo "make $@: not yet available" >&2
	@false

clean:
	rm -rf $(BUILD)

# =============================================================================
# Makefile : lint, test, elab and sign-off targets
# =============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath .)
BUILD     ?= $(ROOT)/build
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
VFLAGS    := --binary --assert --timing -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 \
             -I$(ROOT)/rtl/common $(ROOT)/lint/verilator.vlt

# CTM_COVERAGE=1 builds unit benches with line and user coverage, cold code at -O0
UNIT_CFLAGS ?= -O1
ifdef CTM_COVERAGE
UNIT_OPT  := --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
             -MAKEFLAGS OPT_SLOW=-O0
UNIT_DIR  := $(BUILD)/unit-cov
else
UNIT_OPT  := -CFLAGS $(UNIT_CFLAGS)
UNIT_DIR  := $(BUILD)/unit
endif

export ROOT BUILD VERILATOR JOBS

.PHONY: all lint test elab unit model formal mutants coverage perf synth format pnr gatesim clean

all: lint test elab

lint:
	scripts/lint.sh

test:
	scripts/run_tests.sh dv/tests.list

elab:
	scripts/elab.sh

model:
	scripts/run_model.sh

perf:
	scripts/run_tests.sh dv/perf.list

formal:
	scripts/formal.sh

coverage:
	scripts/coverage.sh

mutants:
	scripts/mutants.py run

# Builds D, S and PnR through the OpenROAD flow's synthesis, then OpenSTA
synth:
	scripts/synth.sh

# PnR build laid out unit by unit through the OpenROAD flow, one at a time
pnr:
	scripts/pnr.sh

# PnR build netlist of make synth in Icarus Verilog, from unknown state
gatesim:
	scripts/gatesim.sh

# Fails on any RTL file that verible-verilog-format would change
format:
	@count=0; \
	for file in $$(find rtl -name '*.sv' -o -name '*.svh' | sort); do \
	  verible-verilog-format --flagfile=lint/verible_format.flags --verify $$file \
	    > /dev/null 2>&1 || { echo "format: $$file"; count=$$((count + 1)); }; \
	done; \
	echo "format: $$count files need formatting"; \
	test $$count -eq 0

# Unit testbench: dv/unit/NAME/tb.f lists sources, top module is tb_NAME.
# UNIT_STEP=build stops after the build and UNIT_STEP=run runs the last build.
unit:
	@test -n "$(T)" || { echo "usage: make unit T=name"; exit 2; }
ifneq ($(UNIT_STEP),run)
	mkdir -p $(UNIT_DIR)/$(T)
	$(VERILATOR) $(VFLAGS) $(UNIT_OPT) --Mdir $(UNIT_DIR)/$(T) --top-module tb_$(T) \
	  -F dv/unit/$(T)/tb.f -o sim > $(UNIT_DIR)/$(T)/build.log 2>&1 || \
	  { tail -40 $(UNIT_DIR)/$(T)/build.log; exit 1; }
endif
ifneq ($(UNIT_STEP),build)
	$(UNIT_DIR)/$(T)/sim +verilator+rand+reset+2 +verilator+seed+$(or $(SEED),1) $(ARGS)
endif

clean:
	rm -rf $(BUILD)

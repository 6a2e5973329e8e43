# ============================================================================
# Makefile : Downpour-PF build, lint, test and sign-off targets
# ============================================================================

SHELL       := /bin/bash
BUILD       ?= build
RTL_F       := rtl/dpf.f
RTL_SRC     := $(shell cat $(RTL_F))
BUILDS      := 0 1 2 3
JOBS        ?= $(shell nproc)

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

VLINT_FLAGS := --lint-only -Wall -Isyn syn/lint.vlt
VSIM_FLAGS  := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
               --x-initial unique --x-assign unique -Irtl

# C++ optimization per testbench: most builds take longer to compile than to run
OPT         ?= -O0
OPT_idx     := -O1
OPT_hwc     := -O1
RUN_FLAGS   := +verilator+rand+reset+2 +verilator+quiet

UNIT_DIRS   := $(sort $(dir $(wildcard dv/unit/*/tests.txt)))
UNITS       := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))

.PHONY: all lint test elab model accept unit-tests top-tests clean $(addprefix unit-,$(UNITS))

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# ----------------------------------------------------------------------------

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator build $$b"; \
	  $(VERILATOR) $(VLINT_FLAGS) -f $(RTL_F) syn/dpf_build.sv --top-module dpf_build -GBuild=$$b; \
	  echo "lint: slang build $$b"; \
	  $(SLANG) -q -f $(RTL_F) syn/dpf_build.sv --top dpf_build -G Build=$$b; \
	done

# ----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design, no latch, loop or bad net
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in 1 0; do \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/build$$b.log -c syn/elab.tcl -- $$b $(RTL_SRC) syn/dpf_build.sv \
	    || { echo "elab: build $$b failed, see $(BUILD)/elab/build$$b.log"; exit 1; }; \
	  echo "elab: build $$b clean"; \
	done

# ----------------------------------------------------------------------------
# Tests: unit testbenches and the top-level testbench
# ----------------------------------------------------------------------------

test: unit-tests top-tests

unit-tests: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@dv/run_unit.sh $* $(BUILD)/unit/$* "$(VERILATOR) $(VSIM_FLAGS) -CFLAGS $(or $(OPT_$*),$(OPT))" "$(RUN_FLAGS)"

top-tests:
	@if [ -f dv/top/tests.txt ]; then dv/run_top.sh $(BUILD)/top "$(VERILATOR) $(VSIM_FLAGS) -CFLAGS $(OPT)" "$(RUN_FLAGS)"; \
	 else echo "top-tests: dv/top/tests.txt missing"; exit 1; fi

# ----------------------------------------------------------------------------
# Acceptance measurements at default size, outside CI for their run time
# ----------------------------------------------------------------------------

accept:
	@TEST_TIMEOUT=3600 dv/run_top.sh $(BUILD)/accept "$(VERILATOR) $(VSIM_FLAGS) -CFLAGS -O1" "$(RUN_FLAGS)" dv/top/accept.txt

# ----------------------------------------------------------------------------
# Murphi models of the buffer coherence, outside CI
# ----------------------------------------------------------------------------

model:
	@command -v rumur > /dev/null || { apt-get update -q && apt-get install -y -q rumur; }
	@dv/model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

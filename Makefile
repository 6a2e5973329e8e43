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

# Every testbench build and every top-level test is a target of its own, so
# make -j spreads them over the cores. Verilator leaves the C++ build to the
# job server of the calling make (the + recipes), so make -j2 caps it as well.
TEST_FLAGS  := $(subst -j $(JOBS) ,,$(VSIM_FLAGS))
TOP_LIST    := dv/top/tests.txt
TOP_BUILDS  := $(shell awk '!/^\#/ && NF {print ($$1 == "known-fail") ? $$2 : $$1}' $(TOP_LIST) | sort -u)
TOP_TESTS   := $(shell awk '!/^\#/ && NF {if ($$1 == "known-fail") print "top-b" $$2 "/" $$3; \
                 else print "top-b" $$1 "/" $$2}' $(TOP_LIST))

.PHONY: $(addprefix top-b,$(TOP_BUILDS)) $(TOP_TESTS)

test: unit-tests top-tests

unit-tests: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	+@dv/run_unit.sh $* $(BUILD)/unit/$* "$(VERILATOR) $(TEST_FLAGS) -CFLAGS $(or $(OPT_$*),$(OPT))" "$(RUN_FLAGS)"

top-tests: $(TOP_TESTS)
	@[ -f $(TOP_LIST) ] || { echo "top-tests: $(TOP_LIST) missing"; exit 1; }
	@[ -n "$(TOP_TESTS)" ] || { echo "top-tests: $(TOP_LIST) lists no test"; exit 1; }
	@echo "top: $(words $(TOP_TESTS)) run, $$(cat $(foreach t,$(TOP_TESTS),$(BUILD)/top/$(subst top-,,$(t)).result) \
	  | grep -c '^KNOWN-FAIL') known failures"

$(addprefix top-b,$(TOP_BUILDS)): top-b%:
	+@dv/run_top.sh $(BUILD)/top "$(VERILATOR) $(TEST_FLAGS) -CFLAGS $(or $(OPT_top$*),$(OPT))" "$(RUN_FLAGS)" \
	  $(TOP_LIST) $* none

$(foreach t,$(TOP_TESTS),$(eval $(t): $(firstword $(subst /, ,$(t)))))

$(TOP_TESTS): top-b%:
	@dv/run_top.sh $(BUILD)/top "" "$(RUN_FLAGS)" $(TOP_LIST) $(subst /, ,$*)

# ----------------------------------------------------------------------------
# Mutants: deliberate test bugs, each on a copy against its catching test
# ----------------------------------------------------------------------------

# Without MUTANT_UNITS every live row runs, and a row without a test (-) fails.
# With it, only rows with a catching test in the named units run.
MUTANT_UNITS ?=
MUTANT_IDS   := $(shell awk -F'\t' -v keep=" $(strip $(MUTANT_UNITS)) " '$$1 ~ /^[0-9]+$$/ && $$7 != "gone" { \
                  split($$7, t, "/"); u = (t[1] == "top") ? "top" : t[2]; \
                  if (keep == "  " || ($$7 != "-" && index(keep, " " u " "))) print $$1 }' dv/mutants/mutants.tsv)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@echo "mutants: $(words $(MUTANT_IDS)) rows killed or waived"

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	+@dv/mutants/run.sh $* "$(VERILATOR) $(TEST_FLAGS) -CFLAGS $(OPT)" "$(RUN_FLAGS)"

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

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing at default size, outside CI
# ----------------------------------------------------------------------------

.PHONY: synth format format-fix

synth:
	@syn/synth.sh $(BUILD)/synth 0

# ----------------------------------------------------------------------------
# Verible formatting of RTL and testbench, outside CI
# ----------------------------------------------------------------------------

FORMAT_SRC   = $(wildcard rtl/*.sv) $(sort $(shell find dv -name '*.sv' -o -name '*.svh'))
FORMAT_FLAGS = --flagfile=syn/verible.flags

# Verible exits 0 on a file it cannot parse, so any message other than the
# verdict counts as a failure.
format:
	@command -v verible-verilog-format > /dev/null || { echo "format: verible-verilog-format not found"; exit 1; }
	@status=0; for f in $(FORMAT_SRC); do \
	  msg=$$(verible-verilog-format $(FORMAT_FLAGS) --verify $$f 2>&1 > /dev/null); rc=$$?; \
	  if [ $$rc -ne 0 ]; then echo "format: $$f needs formatting"; status=1; \
	  elif [ -n "$$msg" ]; then echo "format: $$f cannot be checked"; echo "$$msg" | head -5; status=1; fi; \
	done; \
	[ $$status -eq 0 ] && echo "format: $(words $(FORMAT_SRC)) files clean"; exit $$status

format-fix:
	@command -v verible-verilog-format > /dev/null || { echo "format: verible-verilog-format not found"; exit 1; }
	@status=0; for f in $(FORMAT_SRC); do \
	  msg=$$(verible-verilog-format $(FORMAT_FLAGS) --inplace $$f 2>&1); \
	  if [ $$? -ne 0 ] || [ -n "$$msg" ]; then echo "format-fix: $$f cannot be formatted"; echo "$$msg" | head -5; status=1; fi; \
	done; exit $$status

clean:
	rm -rf $(BUILD)

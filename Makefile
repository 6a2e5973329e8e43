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

# Verilator inlines every testbench task into each test process, which made
# the C++ of a top-level build half as large again. -fno-expand stays off. On
# top-b1 it cut the generated C++ by 29% and the build CPU time by 7%, and on
# unit-csr the build time by 3%, but the tests timed at -O0 ran 9% to 40%
# longer (27% to 31% for top-level e2e_chain).
VSIM_SIZE   := -fno-inline-funcs-eager

VLINT_FLAGS := --lint-only -Wall -Isyn syn/lint.vlt
VSIM_FLAGS  := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
               --x-initial unique --x-assign unique -Irtl $(VSIM_SIZE)

# C++ optimization, set per testbench with OPT_<unit> or OPT_top<build>. A
# top-level build compiles its evaluation files at HOT_top<build> (HOT_OPT
# unless set, none for OPT). A top-level run spends most of its time in
# them, while the test processes make up most of the C++. Builds 2 and 3 stay
# at OPT, because their tests take less time than their builds, and -O1 was
# not measured there. A unit testbench built in parts for its mutants
# compiles its evaluation files at HOT_<unit> where that is set. The index
# cache's and the combiner's tests run longest of the unit tests, and built in
# parts with REUSE_FLAGS the combiner's tests ran about twice as long at -O0
# as they did from one file.
OPT         ?= -O0
HOT_OPT     ?= -O1
HOT_top2    ?= none
HOT_top3    ?= none
HOT_idx     ?= -O1
HOT_hwc     ?= -O1
RUN_FLAGS   := +verilator+rand+reset+2 +verilator+quiet

UNIT_DIRS   := $(sort $(dir $(wildcard dv/unit/*/tests.txt)))
UNITS       := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))

.PHONY: all lint test elab model accept curve unit-tests top-tests clean $(addprefix unit-,$(UNITS))

all: test lint elab

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# ----------------------------------------------------------------------------

# One target per build, so that make -j fills the cores with them
.PHONY: $(addprefix lint-,$(BUILDS))

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator build $*"
	@$(VERILATOR) $(VLINT_FLAGS) -f $(RTL_F) syn/dpf_build.sv --top-module dpf_build -GBuild=$*
	@echo "lint: slang build $*"
	@$(SLANG) -q -f $(RTL_F) syn/dpf_build.sv --top dpf_build -G Build=$*

# ----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design, no latch, loop or bad net
# ----------------------------------------------------------------------------

ELAB_BUILDS := 0 1

.PHONY: $(addprefix elab-,$(ELAB_BUILDS))

elab: $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/build$*.log -c syn/elab.tcl -- $* $(RTL_SRC) syn/dpf_build.sv \
	  || { echo "elab: build $* failed, see $(BUILD)/elab/build$*.log"; exit 1; }
	@echo "elab: build $* clean"

# A mutant starts from a copy of the test build that its row names (unit
# testbench or top-level build) and compiles again only the generated files
# that its fault changes and those that include them. Those test builds and the mutants' are verilated
# with -fno-dfg. With the DFG passes on, Verilator numbers their temporaries
# across the whole model, so one changed line renames members of the class
# headers, which every file includes, and everything compiles again. Without
# them the fault of row 4 changed 6 of 159 generated files of build 1 and no
# header.
REUSE_FLAGS          := -fno-dfg
MUTANT_ROWS          := $(shell awk -F'\t' '$$1 ~ /^[0-9]+$$/ && $$7 ~ /^(unit|top)\// { \
                          split($$7, t, "/"); print $$1 ":" t[1] ":" t[2] }' dv/mutants/mutants.tsv)
MUTANT_UNIT_BENCHES  := $(sort $(foreach r,$(MUTANT_ROWS),$(if $(filter unit,$(word 2,$(subst :, ,$(r)))), \
                          $(word 3,$(subst :, ,$(r))))))
MUTANT_TOP_BUILDS    := $(sort $(foreach r,$(MUTANT_ROWS),$(if $(filter top,$(word 2,$(subst :, ,$(r)))), \
                          $(word 3,$(subst :, ,$(r))))))

# ----------------------------------------------------------------------------
# Tests: unit testbenches and the top-level testbench
# ----------------------------------------------------------------------------

# Every testbench build and every top-level test is a target of its own, so
# make -j spreads them over the cores. The run scripts build the C++ under the
# job server of the calling make (the + recipes), so make -j2 caps it as well.
TEST_FLAGS  := $(subst -j $(JOBS) ,,$(VSIM_FLAGS))

# With coverage among the goals (as in CI), or COVER=1, the unit testbenches and
# top-level build 1 are built with coverage instrumentation, so that their test
# runs also write the data that make coverage merges. The instrumentation only
# counts, so the verdicts are those of a plain build, and one instrumented build
# costs less than a plain and an instrumented one. It makes the C++ compile
# about four times longer, so make test alone builds plain.
COVER         ?= $(if $(filter coverage,$(MAKECMDGOALS)),1)
COV_FLAGS     := --coverage-line --coverage-user
COV_TOP_BUILD := 1
opt_unit     = $(or $(OPT_$(1)),$(OPT))
opt_top      = $(or $(OPT_top$(1)),$(OPT))
hot_top      = $(filter-out none,$(or $(HOT_top$(1)),$(HOT_OPT)))
top_cflags   = -MAKEFLAGS OPT_FAST=$(call opt_top,$(1)) -MAKEFLAGS OPT_SLOW=$(call opt_top,$(1)) \
               $(if $(call hot_top,$(1)),-MAKEFLAGS HOT_OPT=$(call hot_top,$(1)))
unit_cov     = $(if $(COVER),cov)
top_cov      = $(if $(COVER),$(if $(filter $(1),$(COV_TOP_BUILD)),cov))

# Verilator's run-time library is compiled once per optimization level and
# linked into every testbench, where each build folder would compile it again.
# Its model holds a delay, so that it is built for timing as every testbench is.
RUNTIME_OBJS := verilated verilated_timing verilated_threads
runtime_stamp = $(BUILD)/runtime/$(subst -,,$(1))$(2)/built
runtime_flags = $(foreach o,$(RUNTIME_OBJS) $(if $(2),verilated_cov),$(abspath $(BUILD)/runtime/$(subst -,,$(1))$(2))/$(o).o) \
                -MAKEFLAGS VM_GLOBAL_FAST=

# A folder name ending in cov holds the library of the instrumented builds.
$(BUILD)/runtime/%/built: Makefile
	@mkdir -p $(@D)
	@echo 'module runtime; initial #1 $$finish; endmodule' > $(@D)/runtime.sv
	@$(VERILATOR) $(subst --binary,--cc --exe --main,$(TEST_FLAGS)) $(if $(filter %cov,$*),$(COV_FLAGS)) \
	  -CFLAGS -$(patsubst %cov,%,$*) $(@D)/runtime.sv \
	  --top-module runtime -Mdir $(@D) > $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }
	+@$(MAKE) -s -C $(@D) -f Vruntime.mk $(addsuffix .o,$(RUNTIME_OBJS) $(if $(filter %cov,$*),verilated_cov)) \
	  >> $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; echo "runtime: -$* failed"; exit 1; }
	@touch $@

# Lint and elaboration wait for the run-time library only so that make -j
# starts the testbench builds ahead of them.
$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(ELAB_BUILDS)): | $(call runtime_stamp,$(OPT))

TOP_LIST    := dv/top/tests.txt
TOP_BUILDS  := $(shell awk '!/^\#/ && NF {print ($$1 == "known-fail") ? $$2 : $$1}' $(TOP_LIST) | sort -u)
TOP_TESTS   := $(shell awk '!/^\#/ && NF {if ($$1 == "known-fail") print "top-b" $$2 "/" $$3; \
                 else print "top-b" $$1 "/" $$2}' $(TOP_LIST))

.PHONY: $(addprefix top-b,$(TOP_BUILDS)) $(TOP_TESTS)

# Every library the tests and mutants link. CI builds them in a make of their
# own, because make -j2 starts targets without prerequisites (formal, mutants)
# ahead of the testbench builds that wait for a library.
.PHONY: runtime
runtime: $(call runtime_stamp,$(OPT)) $(call runtime_stamp,-O1) \
         $(foreach u,$(UNITS),$(call runtime_stamp,$(call opt_unit,$(u)),$(unit_cov))) \
         $(foreach b,$(TOP_BUILDS),$(call runtime_stamp,$(call opt_top,$(b)),$(call top_cov,$(b))))

# Longest builds first, so that make -j2 does not end on one of them alone
UNITS_FIRST   := idx hwc pfq csr str idx_one
UNITS_ORDERED := $(filter $(UNITS),$(UNITS_FIRST)) $(filter-out $(UNITS_FIRST),$(UNITS))

test: top-tests unit-tests

unit-tests: $(addprefix unit-,$(UNITS_ORDERED))

$(foreach u,$(UNITS),$(eval unit-$(u): $(call runtime_stamp,$(call opt_unit,$(u)),$(unit_cov))))

# A unit testbench compiles as one C++ file, because the precompiled headers
# of a parallel build cost more than they save at this size. A testbench that
# a mutant row names is the exception. Its build is split into one file per
# module part and verilated with REUSE_FLAGS, so that each mutant compiles
# again only the parts that its fault changes.
unit_hot  = $(if $(filter $(1),$(MUTANT_UNIT_BENCHES)),$(filter-out none,$(HOT_$(1))))
unit_vcmd = $(VERILATOR) $(TEST_FLAGS) $(if $(unit_cov),$(COV_FLAGS)) \
            $(if $(filter $(1),$(MUTANT_UNIT_BENCHES)),$(REUSE_FLAGS) -MAKEFLAGS VM_PARALLEL_BUILDS=1, \
            -MAKEFLAGS VM_PARALLEL_BUILDS=0) \
            $(if $(call unit_hot,$(1)),-MAKEFLAGS OPT_FAST=$(call opt_unit,$(1)) \
            -MAKEFLAGS OPT_SLOW=$(call opt_unit,$(1)) -MAKEFLAGS HOT_OPT=$(call unit_hot,$(1)), \
            -CFLAGS $(call opt_unit,$(1))) $(call runtime_flags,$(call opt_unit,$(1)),$(unit_cov))

$(addprefix unit-,$(UNITS)): unit-%:
	+@dv/run_unit.sh $* $(BUILD)/unit/$* "$(call unit_vcmd,$*)" "$(RUN_FLAGS)"

top-tests: $(addprefix top-b,$(TOP_BUILDS)) $(TOP_TESTS)
	@[ -f $(TOP_LIST) ] || { echo "top-tests: $(TOP_LIST) missing"; exit 1; }
	@[ -n "$(TOP_TESTS)" ] || { echo "top-tests: $(TOP_LIST) lists no test"; exit 1; }
	@echo "top: $(words $(TOP_TESTS)) run, $$(cat $(foreach t,$(TOP_TESTS),$(BUILD)/top/$(subst top-,,$(t)).result) \
	  | grep -c '^KNOWN-FAIL') known failures"

$(foreach b,$(TOP_BUILDS),$(eval top-b$(b): $(call runtime_stamp,$(call opt_top,$(b)),$(call top_cov,$(b)))))

top_vcmd     = $(VERILATOR) $(TEST_FLAGS) $(if $(call top_cov,$(1)),$(COV_FLAGS)) \
               $(if $(filter $(1),$(MUTANT_TOP_BUILDS)),$(REUSE_FLAGS)) $(call top_cflags,$(1)) \
               $(call runtime_flags,$(call opt_top,$(1)),$(call top_cov,$(1)))

$(addprefix top-b,$(TOP_BUILDS)): top-b%:
	+@dv/run_top.sh $(BUILD)/top "$(call top_vcmd,$*)" "$(RUN_FLAGS)" $(TOP_LIST) $* none

$(foreach t,$(TOP_TESTS),$(eval $(t): $(firstword $(subst /, ,$(t)))))

$(TOP_TESTS): top-b%:
	@dv/run_top.sh $(BUILD)/top "" "$(RUN_FLAGS)" $(TOP_LIST) $(subst /, ,$*)

# ----------------------------------------------------------------------------
# Mutants: deliberate test bugs, each on a copy against its catching test
# ----------------------------------------------------------------------------

# Without MUTANT_UNITS every live row runs, and a row without a test (-) fails.
# With it, only rows with a catching test in the named units run.
MUTANT_UNITS ?=
# The rows are ordered first mutant of every testbench, then second, and so
# on, so that make -j spreads the copies of one test build over the run.
MUTANT_IDS   := $(shell awk -F'\t' -v keep=" $(strip $(MUTANT_UNITS)) " '$$1 ~ /^[0-9]+$$/ && $$7 != "gone" { \
                  split($$7, t, "/"); u = (t[1] == "top") ? "top" : t[2]; bench = t[1] "/" t[2]; \
                  if (keep == "  " || ($$7 != "-" && index(keep, " " u " "))) print rank[bench]++, $$1 }' \
                  dv/mutants/mutants.tsv | sort -n -k1,1 -k2,2 | cut -d' ' -f2)

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@echo "mutants: $(words $(MUTANT_IDS)) rows killed or waived"

# A row waits for the test build that it reuses, and is built with its command
# (coverage instrumentation included where that build has it). The target of
# a unit testbench runs its tests as well, so make mutants alone runs them too.
define mutant_row
mutant-$(1): $(if $(filter top,$(2)),top-b$(3),unit-$(3))
mutant-$(1): MUTANT_CMD = $$(call $(2)_vcmd,$(3))
mutant-$(1): MUTANT_BASE = $(abspath $(BUILD)/$(2)/$(if $(filter top,$(2)),b)$(3)/obj)
endef
$(foreach r,$(filter $(addsuffix :%,$(MUTANT_IDS)),$(MUTANT_ROWS)), \
  $(eval $(call mutant_row,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	+@BUILD=$(BUILD) MUTANT_BASE=$(MUTANT_BASE) dv/mutants/run.sh $* "$(MUTANT_CMD)" "$(RUN_FLAGS)"

# ----------------------------------------------------------------------------
# Coverage: unit testbenches and top-level build 1, merged against 90%
# ----------------------------------------------------------------------------

# The data come from the test runs of the instrumented builds. A failing test
# fails its test target, and with it this one.
.PHONY: coverage

coverage: $(addprefix unit-,$(UNITS_ORDERED)) $(filter top-b$(COV_TOP_BUILD)/%,$(TOP_TESTS))
	@dv/coverage/report.py $(BUILD) dv/coverage/exclude.txt 90 $(TOP_LIST) $(COV_TOP_BUILD) $(UNITS)

# ----------------------------------------------------------------------------
# Acceptance measurements at default size, outside CI for their run time
# ----------------------------------------------------------------------------

# The C++ build takes its jobs from make's job server, so make -j2 accept caps it
accept:
	+@TEST_TIMEOUT=3600 dv/run_top.sh $(BUILD)/accept "$(VERILATOR) $(TEST_FLAGS) -CFLAGS -O1" "$(RUN_FLAGS)" dv/top/accept.txt

# Range-scan accuracy at each pinned lookahead, in the folder of make accept
curve:
	+@TEST_TIMEOUT=3600 dv/run_top.sh $(BUILD)/accept "$(VERILATOR) $(TEST_FLAGS) -CFLAGS -O1" "$(RUN_FLAGS)" dv/top/curve.txt

# ----------------------------------------------------------------------------
# Murphi models of the buffer coherence, outside CI
# ----------------------------------------------------------------------------

model:
	@command -v rumur > /dev/null || { apt-get update -q && apt-get install -y -q rumur; }
	@dv/model/run.sh $(BUILD)/model

# ----------------------------------------------------------------------------
# Formal proofs at small sizes, each with a Verilator run of its properties
# ----------------------------------------------------------------------------

FORMAL_PROOFS := $(patsubst dv/formal/%/,%,$(sort $(dir $(wildcard dv/formal/*/*.sby))))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@[ -n "$(FORMAL_PROOFS)" ] || { echo "formal: no proof found in dv/formal"; exit 1; }
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs and their simulations passed"

# The proofs' simulations are built without VSIM_SIZE, because Verilator
# 5.052 with -fno-inline-funcs-eager ran past 22 GB verilating the combiner's
# proof harness, which takes 46 MB without it.
FORMAL_FLAGS := $(filter-out $(VSIM_SIZE),$(TEST_FLAGS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: $(call runtime_stamp,-O1)
	+@dv/formal/run.sh $* $(BUILD)/formal/$* "$(VERILATOR) $(FORMAL_FLAGS) -CFLAGS -O1 $(call runtime_flags,-O1)" \
	  "$(RUN_FLAGS)"

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing at default size, outside CI
# ----------------------------------------------------------------------------

.PHONY: synth format format-fix

synth:
	@JOBS=$(JOBS) syn/synth.sh $(BUILD)/synth 0

# ----------------------------------------------------------------------------
# Layout: each unit of build 1 placed and routed alone, outside CI
# ----------------------------------------------------------------------------

# The units laid out whole, then the sub-units that stand for dpf_pfq,
# dpf_str, dpf_hwc and dpf_idx, which are over 40,000 cells at build 1.
# Of dpf_idx_array only the data path is laid out, as its LRU ages and one
# of its eight alike ways. dpf_pfq is also laid out whole at reduced sizes,
# for its own logic. pnr.sh starts them in the order of PNR_UNITS, the
# longest runs first, side by side as the cores and memory allow. PNR_CORES,
# PNR_JOBS, PNR_TOTAL_GB, PNR_MEM_GB and PNR_LIMIT (wall seconds per unit)
# pass through.
PNR_WHOLE    := dpf_csr dpf_mif dpf_ifl dpf_pbuf dpf_rec dpf_thr
PNR_SUBUNITS := dpf_pfq dpf_str_ctx dpf_idx_updq dpf_pfq_inflight dpf_hwc_wq dpf_hwc_rd \
                dpf_pfq_filter_bank dpf_str_core dpf_pfq_sel dpf_pfq_issue dpf_idx_array_way \
                dpf_idx_admit dpf_idx_array_ages dpf_str_hist dpf_pfq_rsv
PNR_UNITS    ?= $(PNR_SUBUNITS) $(PNR_WHOLE)

.PHONY: pnr

pnr:
	@syn/pnr/pnr.sh $(abspath $(BUILD))/pnr $(PNR_UNITS)

# ----------------------------------------------------------------------------
# Gate-level simulation of build 1, unit by unit, outside CI
# ----------------------------------------------------------------------------

# Each unit is mapped alone with a plain ABC map, because it is simulated and
# not timed. GLS_TESTS of build 1 run with its netlist in place of its RTL in
# Verilator, with each cell as its Liberty function, and the netlist alone
# leaves reset from unknown state in Icarus with the ASAP7 cell models.
# GLS_MEM_GB bounds every step, and GLS_STAGES picks the stages (reset,
# smoke). A stage left out fails the target. A unit of GLS_AT_LAYOUT is
# mapped at the sizes of its layout, the PNR_CFG fields of its own or its
# sub-units' entries in syn/pnr/config.mk. dpf_idx is, because its top-level
# build at build 1 needs more memory than a shared machine gives it.
GLS_UNITS     ?= dpf_rec dpf_hwc dpf_idx dpf_ifl dpf_str dpf_pfq dpf_pbuf dpf_mif dpf_thr dpf_csr
GLS_TESTS     ?= smoke
GLS_STAGES    ?= reset smoke
GLS_AT_LAYOUT ?= dpf_idx
export GLS_STAGES GLS_AT_LAYOUT
export GLS_LAYOUT_UNITS := $(PNR_WHOLE) $(PNR_SUBUNITS)

.PHONY: gls

gls: $(call runtime_stamp,$(OPT))
	+@dv/gls/run.sh $(BUILD)/gls "$(GLS_UNITS)" "$(GLS_TESTS)" \
	  "$(VERILATOR) $(TEST_FLAGS) -CFLAGS $(OPT) $(call runtime_flags,$(OPT))" "$(RUN_FLAGS)"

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

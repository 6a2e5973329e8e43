# ============================================================================
# config.mk : OpenROAD flow settings for one unit or sub-unit of build 1
# ============================================================================

# PNR_TOP names the unit or sub-unit. Its Cfg parameter is set to the
# package's SmallCfg, which is build 1, so it needs no wrapper.
PNR_TOP  ?= dpf_thr
PNR_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_TOP)

# A unit laid out at reduced sizes takes the configuration of a package that
# pnr.sh writes into its folder, build 1's with the fields of PNR_CFG lowered
PNR_CFG     = $(PNR_CFG_$(PNR_TOP))
PNR_CFG_PKG = $(WORK_HOME)/dpf_unit_cfg_pkg.sv
PNR_RTL     = $(addprefix $(PNR_ROOT)/,$(shell cat $(PNR_ROOT)/rtl/dpf.f))

export VERILOG_FILES      = $(firstword $(PNR_RTL)) $(if $(PNR_CFG),$(PNR_CFG_PKG)) $(wordlist 2,$(words $(PNR_RTL)),$(PNR_RTL))
export VERILOG_DEFINES    = -D DPF_ASAP7_RAM
export VERILOG_TOP_PARAMS = $(if $(filter $(PNR_TOP),$(PNR_NO_CFG)),, \
                              Cfg $(if $(PNR_CFG),dpf_unit_cfg_pkg::UnitCfg,dpf_pkg::SmallCfg)) \
                            $(PNR_PARAMS_$(PNR_TOP))
export SDC_FILE           = $(PNR_ROOT)/syn/dpf.sdc

# Other parameters of a sub-unit, as its parent sets them in build 1. The
# four stream cores differ only in their stream base, and the first is laid
# out, as is the first of the four banks of the prefetch filter, which differ
# only in the sets they hold. The eight ways of an index array are alike and
# take no configuration.
PNR_NO_CFG                     = dpf_idx_array_way
PNR_PARAMS_dpf_str_core        = Core 0
PNR_PARAMS_dpf_pfq_filter_bank = Banks 4 Bank 0
PNR_PARAMS_dpf_idx_array_way   = PendDepth 2

# Configuration fields lowered for a unit that does not fit the memory and
# time limits at build 1, as field and value pairs. The README gives the
# reason for each.
PNR_CFG_dpf_mif          = AxiReadIds 16 AxiWriteIds 8
PNR_CFG_dpf_ifl          = IflEntries 4
PNR_CFG_dpf_idx_updq     = UpdQueueDepth 8
PNR_CFG_dpf_pfq_inflight = InflightMax 64
PNR_CFG_dpf_hwc_rd       = HistAnswerDepth 2
PNR_CFG_dpf_hwc_wq       = WriteQueueLines 24
PNR_CFG_dpf_pbuf         = PbufLines 8

# Split units laid out whole, beside their sub-units, at sizes under 40,000
# cells. The ports of dpf_pfq also take pins on M6 and M7, because on the
# larger die that M4 and M5 alone need, detailed routing passed 6 GB.
PNR_CFG_dpf_pfq             = InflightMax 8 FilterSets 4
PNR_UTILIZATION_dpf_pfq     = 50
PNR_PIN_LAYERS_H_dpf_pfq    = M4 M6
PNR_PIN_LAYERS_V_dpf_pfq    = M5 M7
PNR_MEM_GB_dpf_pfq          = 9

# Address-space limit of each process of a unit's run in GB, about one and a
# half times the peak resident size of its last clean run, so that pnr.sh can
# run several units side by side. Units not named here take PNR_MEM_GB.
PNR_MEM_GB_dpf_thr             = 4
PNR_MEM_GB_dpf_rec             = 5
PNR_MEM_GB_dpf_idx_admit       = 4
PNR_MEM_GB_dpf_pfq_rsv         = 4
PNR_MEM_GB_dpf_pfq_sel         = 4
PNR_MEM_GB_dpf_pfq_issue       = 6
PNR_MEM_GB_dpf_str_hist        = 4
PNR_MEM_GB_dpf_str_core        = 6
PNR_MEM_GB_dpf_str_ctx         = 8
PNR_MEM_GB_dpf_pfq_filter_bank = 7
PNR_MEM_GB_dpf_idx_array_way   = 4
PNR_MEM_GB_dpf_idx_array_ages  = 4
PNR_MEM_GB_dpf_ifl             = 9

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# Without ABC in the generic pass the adders keep their parallel-prefix form.
# The update queue's age matrix unrolls past slang's default limit at 16
# entries, so the limit is raised as in make synth.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_SLANG_ARGS   = --unroll-limit=100000
export ADDER_MAP_FILE     =

# ----------------------------------------------------------------------------
# RAM macros and corners
# ----------------------------------------------------------------------------

# The fake macros have one Liberty view, which serves both corners
PNR_PLATFORM      = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(PNR_PLATFORM)/lef/fakeregfile_*.lef) \
                                $(wildcard $(PNR_PLATFORM)/lef/fakeram7_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(PNR_PLATFORM)/lib/NLDM/fakeregfile_*.lib) \
                                $(wildcard $(PNR_PLATFORM)/lib/NLDM/fakeram7_*.lib))
export GDS_ALLOW_EMPTY = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# Utilization in percent. A unit whose ports need more pin positions than
# the die edge at the default gives is placed on a larger die.
PNR_UTILIZATION_dpf_pfq_issue      = 25
PNR_UTILIZATION_dpf_hwc_rd         = 30
PNR_UTILIZATION_dpf_str_core       = 22
PNR_UTILIZATION_dpf_idx_array_ages = 30

# The detailed router keeps the finished regions of a quarter of the die, with
# their rail vias, until that quarter is written back, so its memory grows
# with the core area as well as with the cells. The prefetch buffer, whose
# pins fit a smaller die, is packed denser.
PNR_UTILIZATION_dpf_pbuf           = 72
PNR_DENSITY_dpf_pbuf               = 0.85

# Pin layers. A unit with more ports than M4 and M5 hold at a useful
# utilization also takes pins on M6 and M7.
PNR_PIN_LAYERS_H_dpf_hwc_rd = M4 M6
PNR_PIN_LAYERS_V_dpf_hwc_rd = M5 M7

export IO_PLACER_H = $(or $(PNR_PIN_LAYERS_H_$(PNR_TOP)),M4)
export IO_PLACER_V = $(or $(PNR_PIN_LAYERS_V_$(PNR_TOP)),M5)

export CORE_UTILIZATION  ?= $(or $(PNR_UTILIZATION_$(PNR_TOP)),40)
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY     ?= $(or $(PNR_DENSITY_$(PNR_TOP)),0.60)
export MACRO_PLACE_HALO   = 2 2

# The macro placer pushes the tiles of a small unit against the die edge,
# where they cut the port pins behind them off from the low layers. These
# units have their tiles placed in rows at the core centre instead.
PNR_MACROS_CENTRED = dpf_hwc_rd

ifneq ($(filter $(PNR_TOP),$(PNR_MACROS_CENTRED)),)
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macros.tcl
endif

# Cell padding in sites on each side. The LRU ages are a block of reset
# flops, each with a tie cell for its unused set pin. Packed tight, they left
# four spacing violations on M1 at flop pins that detailed routing could not
# clear, and its stubborn-tile pass then ran past 6 GB, so they are spread.
PNR_CELL_PAD_dpf_idx_array_ages = 1

export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(or $(PNR_CELL_PAD_$(PNR_TOP)),0)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(or $(PNR_CELL_PAD_$(PNR_TOP)),0)

# Hold repair margin in ps. The arbiter's fill data leaves from flops whose
# clock arrives up to 19 ps before that of the flop that the port delays are
# referred to, and at a margin of 0 the routed parasitics left the fast
# corner's hold 2 ps short on those outputs.
PNR_HOLD_MARGIN_dpf_pfq = 20

export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_TOP)),0)

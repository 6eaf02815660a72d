# Unit configuration for the OpenROAD flow on ASAP7
export PLATFORM = asap7

# Unit under synthesis and scratchpad depth
GB_UNIT ?= gb_modmul
SPAD_ROWS ?= 4864
export DESIGN_NAME = $(GB_UNIT)
export DESIGN_NICKNAME = $(GB_UNIT)

GB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(GB_ROOT)/syn/blocks.mk

# Source files of each unit
GB_PREFIXES_gb_param = gb_param gb_crc32
GB_PREFIXES_gb_ntt = gb_ntt gb_twid gb_xpose
GB_PREFIXES_gb_kexp = gb_kexp gb_keccak
GB_PREFIXES_gb_kexp_lane = gb_kexp_lane gb_kexp_sampler gb_keccak
GB_PREFIXES_gb_ntt_sched = gb_ntt_sched gb_ntt_exp
GB_PREFIXES_gb_ntt_lead = gb_ntt_lead gb_ntt_exp
# Blocks that layout takes as their own top
GB_PREFIXES_gb_seq_ctx = gb_seq
GB_PREFIXES_gb_dma_rd = gb_dma_rd gb_dma_bgen
GB_PREFIXES_gb_dma_wr = gb_dma_wr gb_dma_bgen
GB_PREFIXES_gb_dma_ct = gb_dma_ct gb_dma_rr
GB_PREFIXES_gb_dma_spw = gb_dma_spw gb_dma_rr
GB_PREFIXES_gb_param_load = gb_param_load gb_crc32
GB_PREFIXES = $(or $(GB_PREFIXES_$(GB_UNIT)),$(GB_UNIT))
GB_UNIT_FILES = $(foreach prefix,$(GB_PREFIXES),$(wildcard $(GB_ROOT)/rtl/units/$(prefix).v) \
                $(sort $(wildcard $(GB_ROOT)/rtl/units/$(prefix)_*.v)))

# gb_top is the KSR build, read from its file list and the KS list that it includes
GB_TOP_LISTS = $(GB_ROOT)/rtl/gb_ksr.f $(GB_ROOT)/rtl/gb_ks.f
GB_TOP_FILES = $(addprefix $(GB_ROOT)/,$(shell grep -hv '^[+-]' $(GB_TOP_LISTS)))
GB_SOURCES = $(if $(filter gb_top,$(GB_UNIT)),$(GB_TOP_FILES), \
             $(sort $(wildcard $(GB_ROOT)/rtl/common/*.v)) $(GB_UNIT_FILES))

# Link the blocks of a synthesis run as models, each through a wrapper in place of its
# source, because slang would pass the source's local parameters to the model
GB_ABSTRACT_DIR = $(WORK_HOME)/abstract
GB_ABSTRACTS = $(if $(filter synth,$(FLOW_VARIANT)),$(GB_BLOCKS_$(GB_UNIT)))
GB_ABSTRACT_BASES = $(foreach block,$(GB_ABSTRACTS),$(call gb_model,$(GB_ABSTRACT_DIR),$(block),$(SPAD_ROWS)))

export VERILOG_FILES = $(filter-out $(foreach block,$(GB_ABSTRACTS),%/rtl/common/$(block).v %/rtl/units/$(block).v), \
                        $(GB_SOURCES) $(sort $(wildcard $(GB_ROOT)/syn/fakeram/*.v))) \
                        $(foreach base,$(GB_ABSTRACT_BASES),$(base).v $(base).ports.v)
export VERILOG_INCLUDE_DIRS = $(GB_ROOT)/rtl/include
export SDC_FILE = $(GB_ROOT)/syn/constraints.sdc

# Scratchpad depth parameter of the units that have one
GB_SPAD_PARAM_gb_cmd = SPAD_ROWS
GB_SPAD_PARAM_gb_seq = SPAD_ROWS
GB_SPAD_PARAM_gb_seq_ctx = SPAD_ROWS
GB_SPAD_PARAM_gb_top = SPAD_ROWS
GB_SPAD_PARAM_gb_spad = ROWS
GB_SPAD_PARAM_gb_spad_bank_group = ROWS
# Reduced-size runs set more top parameters, for example GB_PARAMS="LANES 32"
GB_PARAMS ?=
# Time gb_cmd, gb_seq and gb_top with the rotation path, as the KSR build uses them
GB_PARAMS_gb_cmd = KSR 1
GB_PARAMS_gb_seq = KSR 1
GB_PARAMS_gb_seq_ctx = KSR 1
GB_PARAMS_gb_top = KSR 1
GB_PARAMS_gb_spad_bank_group = ROW_W $(shell python3 -c "print(($(SPAD_ROWS) - 1).bit_length())")
export VERILOG_TOP_PARAMS = $(strip $(if $(GB_SPAD_PARAM_$(GB_UNIT)),$(GB_SPAD_PARAM_$(GB_UNIT)) $(SPAD_ROWS)) $(GB_PARAMS_$(GB_UNIT)) $(GB_PARAMS))
# Refuse a top parameter that the top does not declare, because slang ignores an
# unknown one and the unit would be laid out at full size
GB_TOP_SOURCE = $(firstword $(wildcard $(GB_ROOT)/rtl/units/$(GB_UNIT).v $(GB_ROOT)/rtl/common/$(GB_UNIT).v \
                $(GB_ROOT)/rtl/$(GB_UNIT).v))
gb_param_names = $(if $(1),$(firstword $(1)) $(call gb_param_names,$(wordlist 3,$(words $(1)),$(1))))
GB_UNKNOWN_PARAMS = $(foreach name,$(call gb_param_names,$(VERILOG_TOP_PARAMS)), \
                    $(if $(shell grep -Eqs 'parameter\b[^=;]*\b$(name)\s*=' $(GB_TOP_SOURCE) && echo found),,$(name)))
ifneq ($(strip $(GB_UNKNOWN_PARAMS)),)
$(error $(GB_UNIT) has no parameter named $(strip $(GB_UNKNOWN_PARAMS)))
endif

# RAM macros of the wrapper maps
GB_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256

export ADDITIONAL_LEFS = $(foreach macro,$(GB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
                         $(addsuffix .lef,$(GB_ABSTRACT_BASES))
export ADDITIONAL_LIBS = $(foreach macro,$(GB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib) \
                         $(addsuffix .lib,$(GB_ABSTRACT_BASES))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Hold repair after clock tree synthesis and global routing fixes hold with estimated
# parasitics, and detailed routing then moves a slack by up to about 15 ps (the address
# pins of gb_xpose_slice's macros ended at -13.6 ps after repair to 0). Repair to 30 ps
# so that the routed slack stays positive. Units are picoseconds.
export HOLD_SLACK_MARGIN = 30

# Hold repair stops at a buffer count of 20 % of the instances. gb_dma_ct, at 12 %
# utilization, clocks its read data registers at the die edge up to 90 ps after the
# port reference register, so about two hold buffers for each of the 1,269 endpoints
# below the margin are needed to reach it; its die has room for 40 %.
GB_HOLD_BUFFER_PERCENT_gb_dma_ct = 40
export GB_HOLD_BUFFER_PERCENT = $(GB_HOLD_BUFFER_PERCENT_$(GB_UNIT))
ifneq ($(GB_HOLD_BUFFER_PERCENT),)
export PRE_CTS_TCL = $(GB_ROOT)/syn/hold_budget.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GB_ROOT)/syn/hold_budget.tcl
endif

# Slow corner for synthesis and repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# A block with more ports than its die edge holds at 40 % gets a lower utilization, so
# that pin placement finds a slot for every port (gb_dma_ct has 4,204)
GB_UTILIZATION_gb_dma_ct = 12
export CORE_UTILIZATION ?= $(or $(GB_UTILIZATION_$(GB_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

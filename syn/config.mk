# Unit configuration for the OpenROAD flow on ASAP7
export PLATFORM = asap7

# Unit under synthesis and scratchpad depth
GB_UNIT ?= gb_modmul
SPAD_ROWS ?= 4864
export DESIGN_NAME = $(GB_UNIT)
export DESIGN_NICKNAME = $(GB_UNIT)

GB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Source files of each unit
GB_PREFIXES_gb_param = gb_param gb_crc32
GB_PREFIXES_gb_ntt = gb_ntt gb_twid gb_xpose
GB_PREFIXES_gb_kexp = gb_kexp gb_keccak
GB_PREFIXES_gb_ntt_sched = gb_ntt_sched gb_ntt_exp
GB_PREFIXES_gb_ntt_lead = gb_ntt_lead gb_ntt_exp
GB_PREFIXES = $(or $(GB_PREFIXES_$(GB_UNIT)),$(GB_UNIT))
GB_UNIT_FILES = $(foreach prefix,$(GB_PREFIXES),$(wildcard $(GB_ROOT)/rtl/units/$(prefix).v) \
                $(sort $(wildcard $(GB_ROOT)/rtl/units/$(prefix)_*.v)))
GB_TOP_FILES = $(addprefix $(GB_ROOT)/,$(shell grep -v '^[+-]' $(GB_ROOT)/rtl/gb_ks.f))
GB_SOURCES = $(if $(filter gb_top,$(GB_UNIT)),$(GB_TOP_FILES), \
             $(sort $(wildcard $(GB_ROOT)/rtl/common/*.v)) $(GB_UNIT_FILES))
export VERILOG_FILES = $(filter-out $(foreach block,$(GB_ABSTRACTS),%/rtl/common/$(block).v %/rtl/units/$(block).v), \
                        $(GB_SOURCES) $(sort $(wildcard $(GB_ROOT)/syn/fakeram/*.v))) \
                        $(foreach block,$(GB_ABSTRACTS),$(GB_ABSTRACT_DIR)/$(block).v)
export VERILOG_INCLUDE_DIRS = $(GB_ROOT)/rtl/include
export SDC_FILE = $(GB_ROOT)/syn/constraints.sdc

# Scratchpad depth parameter of the units that have one
GB_SPAD_PARAM_gb_cmd = SPAD_ROWS
GB_SPAD_PARAM_gb_seq = SPAD_ROWS
GB_SPAD_PARAM_gb_top = SPAD_ROWS
GB_SPAD_PARAM_gb_spad = ROWS
# Reduced-size runs set more top parameters, for example GB_PARAMS="LANES 32"
GB_PARAMS ?=
# Time gb_seq with its rotation path, as the KSR build uses it
GB_PARAMS_gb_seq = KSR 1
export VERILOG_TOP_PARAMS = $(strip $(if $(GB_SPAD_PARAM_$(GB_UNIT)),$(GB_SPAD_PARAM_$(GB_UNIT)) $(SPAD_ROWS)) $(GB_PARAMS_$(GB_UNIT)) $(GB_PARAMS))

# RAM macros of the wrapper maps
GB_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256

# Blocks that a unit's synthesis links as timing models of their own runs. Each model
# comes with a port-only module in place of the block's source, because slang would
# pass the source's local parameters to the model.
GB_ABSTRACTS_gb_twid = gb_modmul
GB_ABSTRACTS_gb_ntt = gb_ntt_bfly gb_xpose gb_twid
GB_ABSTRACTS = $(if $(filter synth,$(FLOW_VARIANT)),$(GB_ABSTRACTS_$(GB_UNIT)))
GB_ABSTRACT_DIR = $(WORK_HOME)/abstract

export ADDITIONAL_LEFS = $(foreach macro,$(GB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
                         $(foreach block,$(GB_ABSTRACTS),$(GB_ABSTRACT_DIR)/$(block).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib) \
                         $(foreach block,$(GB_ABSTRACTS),$(GB_ABSTRACT_DIR)/$(block).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow corner for synthesis and repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

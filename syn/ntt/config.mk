# NTT datapath synthesis

export PLATFORM = asap7

export SYN_TOP ?= gb_ntt_bfly
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)

export NTT_SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export VERILOG_FILES = $(NTT_SYN_ROOT)/rtl/common/gb_modmul.v \
                       $(NTT_SYN_ROOT)/rtl/units/gb_ntt_bfly.v \
                       $(NTT_SYN_ROOT)/rtl/units/gb_ntt_exp.v \
                       $(NTT_SYN_ROOT)/rtl/units/gb_ntt_sched.v \
                       $(NTT_SYN_ROOT)/rtl/units/gb_ntt_lead.v
export VERILOG_INCLUDE_DIRS = $(NTT_SYN_ROOT)/rtl/include
export SDC_FILE = $(NTT_SYN_ROOT)/syn/ntt/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

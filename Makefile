# Goby-FHE build and test targets
SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Shipped builds, each with its file list rtl/gb_NAME.f and its KSR value
BUILDS ?= ks ksr
KSR_ks := 0
KSR_ksr := 1
BUILD_ARGS = $(foreach b,$(BUILDS),$(b):$(KSR_$(b)))

# Compile the simulation at -O1 and its constructors at -O0, because the build takes longer than the CI runs
INC := -Irtl/include
VL_OPT ?= -O1
VL_EXTRA ?=
VL_SIM_FLAGS := $(INC) --x-assign unique --x-initial unique --assert -O2 \
	-CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_SLOW=-O0" \
	-Wno-fatal -j $(JOBS) --output-split 20000 --output-split-cfuncs 1000 $(VL_EXTRA)

# Headers of the unit testbenches, which share the model's modular arithmetic
TB_INC := -I$(CURDIR)/dv/unit/common -I$(CURDIR)/dv/model
TB_UTIL := dv/unit/common/tb_util.h dv/model/gb_modarith.h

# Compile through ccache where it is installed, so mutants and reruns reuse unchanged objects
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

# Unit and top-level tests register themselves here
UNIT_TESTS :=
FORMAL_TARGETS :=
FORMAL_PROOFS :=
include $(sort $(wildcard dv/unit/*/test.mk))
include $(sort $(wildcard dv/top/*.mk))
include $(sort $(wildcard dv/model/test.mk))
include $(sort $(wildcard dv/formal/*/test.mk))
include $(sort $(wildcard syn/*/syn.mk syn/syn.mk))
include $(sort $(wildcard dv/gate/*.mk))

# Quick top-level suite on every shipped build, with the 4 MiB scratchpad, or the tests
# named in TOP_TESTS. The memory model's self-test runs as a test of its own, because the
# quick suites run side by side and would otherwise build and run one binary at once
TOP_QUICK := $(addprefix test-top-,$(BUILDS))
UNIT_TESTS := $(addprefix top-,$(BUILDS)) $(filter-out top,$(UNIT_TESTS)) top-mem

.PHONY: $(TOP_QUICK)
$(TOP_QUICK): test-top-%:
	@test -f rtl/gb_$*.f || { echo "build $*: file list rtl/gb_$*.f is missing"; exit 1; }
	$(call top_build,$*,$*,$(KSR_$*),304,0)
	$(BUILD)/top/$*/Vtb_top +verilator+rand+reset+2 +seed=$(TOP_SEED) \
		+known=$(shell $(PYTHON) dv/scripts/flow.py top-known) +suite=quick \
		$(if $(TOP_TESTS),+tests=$(TOP_TESTS))

# Surviving mutants proved equivalent to the original RTL, by eqy or an sby miter
MUTANT_PROOFS := M07 M16 M27

.PHONY: all ci lint test elab mutants mutants-eqy coverage formal clean
all: lint test elab

ci: lint test elab mutants

lint:
	@$(PYTHON) dv/scripts/lint.py $(BUILD_ARGS)

test:
	@COVERAGE=$(COVERAGE) $(PYTHON) dv/scripts/run_tests.py $(UNIT_TESTS)

elab:
	@$(PYTHON) dv/scripts/elab.py $(BUILD_ARGS)

# Every row of the mutant table
mutants:
	@$(PYTHON) dv/scripts/mutants.py run

mutants-eqy:
	@$(PYTHON) dv/scripts/mutants.py prove $(MUTANT_PROOFS)

# Line, branch and cover-point coverage of the unit tests and the quick top-level suite, with
# COV_WORKERS tests at once, COV_TOP_WORKERS of them top-level, and the long targets in COV_LONG
COV_WORKERS ?= 4
COV_TOP_WORKERS ?= 2
COV_LONG ?=
# make test COVERAGE=1 runs every test on its coverage build, so make coverage COV_REUSE=1 only reports
COVERAGE ?= 0
coverage:
	@COV_WORKERS=$(COV_WORKERS) COV_TOP_WORKERS=$(COV_TOP_WORKERS) COV_LONG="$(COV_LONG)" \
		$(PYTHON) dv/scripts/coverage.py $(UNIT_TESTS)

# Every proof of FORMAL_PROOFS, each as NAME:FILE:TASK:SECONDS with its wall-clock limit
formal:
	@$(PYTHON) dv/scripts/formal.py $(FORMAL_PROOFS)

clean:
	rm -rf $(BUILD)

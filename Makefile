# Goby-FHE build and test targets
SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

INC := -Irtl/include
VL_SIM_FLAGS := $(INC) --x-assign unique --x-initial unique --assert -O2 \
	-CFLAGS "-O2 -std=c++17" -Wno-fatal -j $(JOBS) --output-split 20000 --output-split-cfuncs 1000

# Unit and top-level tests register themselves here
UNIT_TESTS :=
FORMAL_TARGETS :=
include $(sort $(wildcard dv/unit/*/test.mk))
include $(sort $(wildcard dv/top/*.mk))
include $(sort $(wildcard dv/model/test.mk))
include $(sort $(wildcard dv/formal/*/test.mk))
include $(sort $(wildcard syn/*/syn.mk syn/syn.mk))

# Units whose share of the mutant table runs in CI
MUTANT_UNITS := modmul dma cmd param auto bconv kmac mdown seq ntt spad kexp

.PHONY: all ci lint test elab mutants formal clean
all: lint test elab

ci: lint test elab mutants

lint:
	@$(PYTHON) dv/scripts/lint.py

test:
	@$(PYTHON) dv/scripts/run_tests.py $(UNIT_TESTS)

elab:
	@$(PYTHON) dv/scripts/elab.py

mutants:
	@$(PYTHON) dv/scripts/mutants.py run $(MUTANT_UNITS)

formal: $(FORMAL_TARGETS)

clean:
	rm -rf $(BUILD)

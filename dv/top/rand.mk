# Constrained-random soak of the top level
.PHONY: test-top-rand test-top-rand-long test-top-rand-ksr107 top-rand-build

# The short soak runs in make test
UNIT_TESTS += top-rand

# The soak has its own main, so its builds swap tb_top.cpp for the soak's file
rand_build = $(subst $(CURDIR)/dv/top/tb_top.cpp,$(CURDIR)/dv/top/top_rand_tests.cpp,$(call top_build,$(1),$(2),$(3),$(4),0))

RAND_SEEDS ?= 1 2
RAND_JOBS ?= 24
RAND_LONG_SEEDS ?= $(shell seq 101 124)
RAND_LONG_JOBS ?= 100
RAND_BUILDS ?= ks ksr

top-rand-build:
	@rc=0; \
	$(foreach b,$(RAND_BUILDS),{ $(call rand_build,rand_$(b),$(b),$(KSR_$(b)),304); } || rc=1;) \
	exit $$rc

# Run every seed on every build even when an earlier one fails; the exit status is 1 if any failed
rand_run = rc=0; \
	for s in $(1); do \
		for b in $(RAND_BUILDS); do \
			$(BUILD)/top/rand_$$b/Vtb_top +verilator+rand+reset+2 +seed=$$s +jobs=$(2) || rc=1; \
		done; \
	done; \
	exit $$rc

# A few seeds at the 4 MiB scratchpad
test-top-rand: top-rand-build
	@$(call rand_run,$(RAND_SEEDS),$(RAND_JOBS))

test-top-rand-long: top-rand-build
	@$(call rand_run,$(RAND_LONG_SEEDS),$(RAND_LONG_JOBS))

# KSR seed 107 alone, which once lost a DESC_ERROR record after a PARAM_LOAD record of the same queue
test-top-rand-ksr107: top-rand-build
	@$(BUILD)/top/rand_ksr/Vtb_top +verilator+rand+reset+2 +seed=107 +jobs=100

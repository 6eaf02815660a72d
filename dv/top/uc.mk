# Use cases 1, 4 and 5 at every ring degree, on the full scratchpad build
.PHONY: top-full-build test-top-uc1-13 test-top-rings test-top-corners

# Shard k/n of a sweep, empty for the whole sweep in one process
UC_SHARD ?=
UC_SHARD_ARG := $(if $(UC_SHARD),+shard=$(UC_SHARD))

top-full-build:
	$(call top_build_dir,$(BUILD)/top-full,4864)

# Use case 1 at N = 2^13, with and without the fused rescale
test-top-uc1-13: top-full-build
	$(BUILD)/top-full/Vtb_top $(TOP_RUN) +tests=top_uc1_13 $(UC_SHARD_ARG)

# Key switches at N = 2^14, 2^15 and 2^16, the largest KS job last
test-top-rings: top-full-build
	$(BUILD)/top-full/Vtb_top $(TOP_RUN) +tests=top_ring_14,top_ring_15,top_ring_16,top_ring_16_max

# The corner cases of the requirements, each a named test
test-top-corners: top-full-build
	$(BUILD)/top-full/Vtb_top $(TOP_RUN) \
		+tests=top_corner_dnum1,top_corner_short_digit,top_corner_rescale_l1,top_corner_barrett_max,top_corner_commit_race

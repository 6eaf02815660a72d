.PHONY: test-top-review

# The directed tests of the design review findings on the 4 MiB KSR build; top_review_kept_offsets
# needs the full scratchpad and runs in test-top-rot-long
REVIEW_TESTS := top_review_abort_pair_sweep,top_review_launch_ahead,top_review_reset_ahead,top_review_wide_recompute,top_review_wide_dnum6
test-top-review:
	$(call top_build,ksr,ksr,1,304,0)
	@$(call top_each_seed,$(BUILD)/top/ksr/Vtb_top,+tests=$(REVIEW_TESTS))

.PHONY: test-top-rot-long test-top-uc6

# A job whose kept digits would pass the nine-bit region offsets and the largest rotation
# jobs on the full scratchpad, a job that cannot keep its extended digits on the 4 MiB
# build, and rotations with every ring one limb deep; every part runs even when an earlier
# one fails
test-top-rot-long:
	@rc=0; \
	{ $(call top_build,ksr_full,ksr,1,4864,0); } || rc=1; \
	$(BUILD)/top/ksr_full/Vtb_top $(TOP_RUN) +tests=top_review_kept_offsets,top_rot_n16_r1,top_rot_n16_r8 || rc=1; \
	{ $(call top_build,ksr,ksr,1,304,0); } || rc=1; \
	$(BUILD)/top/ksr/Vtb_top $(TOP_RUN) +tests=top_rot_recompute || rc=1; \
	{ $(call top_build,ksr_one_limb,ksr,1,304,1); } || rc=1; \
	$(BUILD)/top/ksr_one_limb/Vtb_top $(TOP_RUN) +tests=top_rot,top_rot_key_error,top_rot_mixed,top_rot_key_error_ahead || rc=1; \
	exit $$rc

# Use case 6 needs the full scratchpad at N = 2^13 with 24 Q limbs; TOP_SEED=1,2 runs two
# backpressure patterns
test-top-uc6:
	$(call top_build,ksr_full,ksr,1,4864,0)
	@$(call top_each_seed,$(BUILD)/top/ksr_full/Vtb_top,+tests=top_uc6)

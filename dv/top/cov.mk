# Directed tests of the test plan's cover points that make test does not reach
.PHONY: test-top-cov-long test-top-cov-rings

COV_TOP_TESTS := top_cov_errors_modup top_cov_errors_kmac top_cov_errors_moddown \
	top_cov_special_counts top_cov_param_read top_cov_abort_launch top_cov_abort_kmac \
	top_cov_rot_six_seven top_cov_spad_contention top_cov_bank_release

# Every test on the 4 MiB KSR build of the quick suite, which also runs KS jobs
test-top-cov-long:
	$(call top_build,ksr,ksr,1,304,0)
	$(BUILD)/top/ksr/Vtb_top $(TOP_RUN) +tests=$(subst $(eval) ,$(comma),$(COV_TOP_TESTS))

# The rings of N = 2^15 and 2^16 from test-top-rings, without its largest job, for their cover points
test-top-cov-rings: top-full-build
	$(BUILD)/top-full/Vtb_top $(TOP_RUN) +tests=top_ring_15,top_ring_16

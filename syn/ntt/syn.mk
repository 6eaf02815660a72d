# NTT block runs

.PHONY: syn-ntt-ctrl

# The butterfly lane and the engine's controllers, each on its own
syn-ntt-ctrl:
	@set -e; for block in ntt_bfly ntt_sched ntt_lead; do \
	  $(MAKE) --no-print-directory synth-$$block; \
	done

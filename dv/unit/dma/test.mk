UNIT_TESTS += dma

DMA_RTL := rtl/common/gb_fifo.v rtl/common/gb_ram_1r1w.v $(sort $(wildcard rtl/units/gb_dma*.v))
DMA_SVA := rtl/sva/gb_chk_pkg.sv rtl/sva/gb_fifo_chk.sv rtl/sva/gb_axi_chk.sv rtl/sva/gb_dma_chk.sv

.PHONY: test-dma dma-build
dma-build:
	@mkdir -p $(BUILD)/dma
	$(VERILATOR) --cc --exe --build $(VL_SIM_FLAGS) --top-module gb_dma \
		-CFLAGS "$(TB_INC)" -Mdir $(BUILD)/dma -o tb_dma \
		$(DMA_RTL) $(DMA_SVA) $(CURDIR)/dv/unit/dma/tb_dma.cpp

test-dma: dma-build
	$(BUILD)/dma/tb_dma +verilator+rand+reset+2

# Every case on eight more seeds, outside CI
.PHONY: test-dma-seeds
test-dma-seeds: test-dma
	@failed=0; for seed in 1 2 3 4 5 6 7 8; do \
		echo "seed $$seed"; \
		$(BUILD)/dma/tb_dma +verilator+rand+reset+2 +seed=$$seed | tail -1; \
		test $${PIPESTATUS[0]} -eq 0 || failed=1; \
	done; exit $$failed

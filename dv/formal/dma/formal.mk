# Record writer proof, bounded at 15 steps from reset

FORMAL_TARGETS += dv/formal/dma/dma.sby:bmc dv/formal/dma/dma.sby:cover

.PHONY: formal-dma
formal-dma:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory formal-run-dma_bmc formal-run-dma_cover

# Record writer proofs: k-induction of the safety properties, of the
# progress bound and of the open records of channels 3 and 4, reachability of
# two accounting invariants, bounded checks of the rest to 15 and 13 steps,
# and two covers. The short tasks come first, so that a proof listed after
# them starts early on two jobs.

FORMAL_TARGETS += dv/formal/dma/dma.sby:bmc dv/formal/dma/dma.sby:cover \
	dv/formal/dma/dma.sby:bmc_accounting dv/formal/dma/dma.sby:accounting_pdr \
	dv/formal/dma/dma.sby:prove dv/formal/dma/dma.sby:progress dv/formal/dma/dma.sby:pointers \
	dv/formal/dma/dma.sby:cover_whole

.PHONY: formal-dma
formal-dma:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory formal-run-dma_bmc formal-run-dma_cover formal-run-dma_bmc_accounting \
		formal-run-dma_accounting_pdr formal-run-dma_prove \
		formal-run-dma_progress formal-run-dma_pointers formal-run-dma_cover_whole

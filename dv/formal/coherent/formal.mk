# Coherent bank proofs: the word accounting, the RAM read and the sums, each
# by k-induction

FORMAL_TARGETS += dv/formal/coherent/coherent.sby:control dv/formal/coherent/coherent.sby:sum \
	dv/formal/coherent/coherent.sby:ram

.PHONY: formal-coherent
formal-coherent:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory formal-run-coherent_control formal-run-coherent_sum \
		formal-run-coherent_ram

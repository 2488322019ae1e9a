# Solver set bank ownership: k-induction of the write gating and the bank
# choice with the hypotheses that tie the write queue to the schedule

FORMAL_TARGETS += dv/formal/null/null.sby:prove

.PHONY: formal-null
formal-null:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory formal-run-null_prove

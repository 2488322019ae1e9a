# PDAP bank forwarding proof

FORMAL_TARGETS += dv/formal/pdap/pdap.sby:prove

.PHONY: formal-pdap
formal-pdap:
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory formal-run-pdap_prove

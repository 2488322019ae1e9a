# PDAP accumulation

PDAP_SOURCES := -f rtl/common.f -f rtl/macros.f -f rtl/pdap.f
PDAP_CHECKERS := -f rtl/common_sva.f rtl/pdap/bw_pdap_bank_checker.sv rtl/pdap/bw_pdap_checker.sv
PDAP_TB := dv/unit/pdap/bw_pdap_model_pkg.sv dv/unit/pdap/tb_bw_pdap.sv --top tb_bw_pdap
PDAP_SIM = $(SIM_RUN) $(PDAP_SOURCES) $(PDAP_CHECKERS) $(PDAP_TB)

PDAP_TESTS := test-pdap-reduced test-pdap-full test-pdap-budget test-pdap-bank

UNIT_TESTS += test-pdap
.PHONY: test-pdap $(PDAP_TESTS)
test-pdap: $(PDAP_TESTS)

# Every scenario on four slots and on sixteen
test-pdap-reduced:
	$(call run_test,pdap_reduced,$(PDAP_SIM) -G SLOTS=4 -G SEED=1 --seed 1 $(call SIM_RANDOM_INIT,bw_pdap,1))

test-pdap-full:
	$(call run_test,pdap_full,$(PDAP_SIM) -G SLOTS=16 -G SEED=2 --seed 2 $(call SIM_RANDOM_INIT,bw_pdap,2))

# All 64 directions drained at N = 4,096 spacing
test-pdap-budget:
	$(call run_test,pdap_budget,$(PDAP_SIM) -G SLOTS=16 -G SEED=3 -G BUDGET=1 --seed 3 $(call SIM_RANDOM_INIT,bw_pdap,3))

# One bank with windows of two words, back to back, as in the bank's proof
PDAP_BANK_SOURCES := -f rtl/common.f -f rtl/macros.f -f rtl/pdap.f rtl/pdap/bw_pdap_bank_checker.sv \
	dv/unit/pdap/tb_bw_pdap_bank.sv --top tb_bw_pdap_bank -G DIRS=2 -G WINDOW_BINS=4 -G WORD_BINS=2 -G POWER_W=4

test-pdap-bank:
	$(call run_test,pdap_bank,$(SIM_RUN) $(PDAP_BANK_SOURCES) -G SEED=4 --seed 4 $(call SIM_RANDOM_INIT,bw_pdap_bank,4))

COV_TESTS += pdap_reduced pdap_bank
COV_SOURCES_pdap_reduced := $(PDAP_SOURCES) $(PDAP_CHECKERS) $(PDAP_TB) -G SLOTS=4 -G SEED=1
COV_SOURCES_pdap_bank := $(PDAP_BANK_SOURCES) -G SEED=4

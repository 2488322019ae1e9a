# Framer

FRAMER_SIM = $(SIM_RUN) -f rtl/framer.f rtl/framer/bw_framer_checker.sv rtl/framer/bw_framer_sets_checker.sv \
	dv/unit/framer/tb_bw_framer.sv --top tb_bw_framer

FRAMER_TESTS := test-framer-reduced test-framer-random-start test-framer-full

UNIT_TESTS += test-framer
.PHONY: test-framer $(FRAMER_TESTS)
test-framer: $(FRAMER_TESTS)

# Reduced build, every FFT size up to 1,024
test-framer-reduced:
	$(call run_test,framer_reduced,$(FRAMER_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 1)

# Random start state of the framer
test-framer-random-start:
	$(call run_test,framer_random_start,$(FRAMER_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 2 $(call SIM_RANDOM_INIT,bw_framer,2))

# Shipped build, N = 4,096, 2,048 and 1,024
test-framer-full:
	$(call run_test,framer_full,$(FRAMER_SIM) -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12 -G RANDOM_PERIODS=600 --seed 3 $(call SIM_RANDOM_INIT,bw_framer,3))

COV_TESTS += framer_reduced framer_random_start
COV_SOURCES_framer_reduced := -f rtl/framer.f rtl/framer/bw_framer_checker.sv rtl/framer/bw_framer_sets_checker.sv \
	dv/unit/framer/tb_bw_framer.sv --top tb_bw_framer -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
COV_SEED_framer_reduced := 1
COV_SOURCES_framer_random_start := $(COV_SOURCES_framer_reduced)
COV_SEED_framer_random_start := 2

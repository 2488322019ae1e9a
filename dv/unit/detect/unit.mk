# Detection

DETECT_SOURCES := -f rtl/detect.f rtl/common/bw_square.v
DETECT_CHECKERS := rtl/detect/bw_detect_checker.sv
DETECT_TB := dv/unit/detect/bw_detect_model_pkg.sv dv/unit/detect/tb_bw_detect.sv --top tb_bw_detect
DETECT_SIM = $(SIM_RUN) $(DETECT_SOURCES) $(DETECT_CHECKERS) $(DETECT_TB)

DETECT_TESTS := test-detect-reduced test-detect-full

UNIT_TESTS += test-detect
.PHONY: test-detect $(DETECT_TESTS)
test-detect: $(DETECT_TESTS)

# Four slots with many back-to-back windows, then sixteen slots
test-detect-reduced:
	$(call run_test,detect_reduced,$(DETECT_SIM) -G SLOTS=4 -G SEED=1 -G RANDOM_PERIODS=24 --seed 1 $(call SIM_RANDOM_INIT,bw_detect,1))

test-detect-full:
	$(call run_test,detect_full,$(DETECT_SIM) -G SLOTS=16 -G SEED=2 -G RANDOM_PERIODS=8 --seed 2 $(call SIM_RANDOM_INIT,bw_detect,2))

COV_TESTS += detect_reduced
COV_SOURCES_detect_reduced := $(DETECT_SOURCES) $(DETECT_CHECKERS) $(DETECT_TB) -G SLOTS=4 -G SEED=1 -G RANDOM_PERIODS=24

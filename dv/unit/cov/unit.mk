# Covariance estimation

COV_UNIT_SOURCES := -f rtl/common.f -f rtl/macros.f -f rtl/cov.f
COV_UNIT_CHECKERS := -f rtl/common_sva.f -f rtl/cov_sva.f
COV_UNIT_TB := dv/unit/cov/tb_bw_cov.sv --top tb_bw_cov
COV_UNIT_SIM = $(SIM_RUN) $(COV_UNIT_SOURCES) $(COV_UNIT_CHECKERS) $(COV_UNIT_TB)

COV_CASES := basic masked faults quiet aborts records drops reset random long corners
COV_UNIT_TESTS := $(foreach case,$(COV_CASES),test-cov-$(case)) test-cov-full-basic test-cov-full-random \
	test-cov-full-4096 test-cov-full-long test-cov-full-corners

UNIT_TESTS += test-cov
.PHONY: test-cov $(COV_UNIT_TESTS)
test-cov: $(COV_UNIT_TESTS)

# Reduced build, one case each, from a random start state
define cov_case
test-cov-$(1):
	$$(call run_test,cov_$(1),$$(COV_UNIT_SIM) -G LANES=4 -G LOG2N_MAX=10 --seed 3 +test=$(1) +seed=3 \
		$$(call SIM_RANDOM_INIT,bw_cov,3))
endef
$(foreach case,$(COV_CASES),$(eval $(call cov_case,$(case))))

# Full build at N = 1,024
test-cov-full-basic:
	$(call run_test,cov_full_basic,$(COV_UNIT_SIM) -G LANES=16 -G LOG2N_MAX=12 --seed 4 +test=basic +seed=4 \
		$(call SIM_RANDOM_INIT,bw_cov,4))

test-cov-full-random:
	$(call run_test,cov_full_random,$(COV_UNIT_SIM) -G LANES=16 -G LOG2N_MAX=12 --seed 6 +test=random +seed=6 \
		$(call SIM_RANDOM_INIT,bw_cov,6))

# Full build at N = 4,096, every setting changing
test-cov-full-4096:
	$(call run_test,cov_full_4096,$(COV_UNIT_SIM) -G LANES=16 -G LOG2N_MAX=12 --seed 8 +test=random +seed=8 \
		+log2n=12 $(call SIM_RANDOM_INIT,bw_cov,8))

# Full build with m = 7 and full-scale bins
test-cov-full-long:
	$(call run_test,cov_full_long,$(COV_UNIT_SIM) -G LANES=16 -G LOG2N_MAX=12 --seed 9 +test=long +seed=9 \
		$(call SIM_RANDOM_INIT,bw_cov,9))

# Full build at N = 4,096 with m = 7 and bins at -32768 and 32767, so the
# block sums reach 2^47 and the exponent 18
test-cov-full-corners:
	$(call run_test,cov_full_corners,$(COV_UNIT_SIM) -G LANES=16 -G LOG2N_MAX=12 --seed 10 +test=corners +seed=10 \
		+log2n=12 $(call SIM_RANDOM_INIT,bw_cov,10))

# Coverage of every case on the reduced build
COV_TESTS += $(foreach case,$(COV_CASES),cov_$(case))
define cov_coverage
COV_SOURCES_cov_$(1) := $$(COV_UNIT_SOURCES) $$(COV_UNIT_CHECKERS) $$(COV_UNIT_TB) -G LANES=4 -G LOG2N_MAX=10
COV_PLUSARGS_cov_$(1) := +test=$(1) +seed=3
COV_SEED_cov_$(1) := 3
endef
$(foreach case,$(COV_CASES),$(eval $(call cov_coverage,$(case))))

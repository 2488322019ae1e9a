# Coherent averaging

COH_SOURCES := -f rtl/common.f -f rtl/macros.f rtl/zc/bw_zc_sincos.v -f rtl/coherent.f
COH_CHECKERS := -f rtl/common_sva.f -f rtl/coherent_sva.f
COH_TB := +incdir+dv/unit/coherent dv/unit/coherent/bw_coherent_model_pkg.sv dv/unit/coherent/tb_bw_coherent.sv \
	--top tb_bw_coherent
COH_SIM = $(SIM_RUN) $(COH_SOURCES) $(COH_CHECKERS) $(COH_TB)

COH_CASES := blocks saturation modes track_k1 commit_k aborts skips reset random gate cordic_small locked_shifts weak_lock \
	reference unlock_at_start header_lock
COH_TESTS := $(foreach case,$(COH_CASES),test-coherent-$(case)) test-coherent-full-throughput \
	test-coherent-full-commit_k test-coherent-full-random

UNIT_TESTS += test-coherent
.PHONY: test-coherent $(COH_TESTS)
test-coherent: $(COH_TESTS)

# Reduced build, one case each, from a random start state
define coherent_case
test-coherent-$(1):
	$$(call run_test,coherent_$(1),$$(COH_SIM) -G SLOTS=4 -G LANES=4 --seed 5 +test=$(1) +seed=5 +episodes=150 \
		$$(call SIM_RANDOM_INIT,bw_coherent,5))
endef
$(foreach case,$(COH_CASES),$(eval $(call coherent_case,$(case))))

# Full build: 16 blocks ending in one period at N = 4,096
test-coherent-full-throughput:
	$(call run_test,coherent_full_throughput,$(COH_SIM) -G SLOTS=16 -G LANES=16 --seed 6 +test=throughput \
		+seed=6 $(call SIM_RANDOM_INIT,bw_coherent,6))

# Sixteen blocks of k = 2 waiting while a commit of k = 6 applies
test-coherent-full-commit_k:
	$(call run_test,coherent_full_commit_k,$(COH_SIM) -G SLOTS=16 -G LANES=16 --seed 8 +test=commit_k \
		+seed=8 $(call SIM_RANDOM_INIT,bw_coherent,8))

test-coherent-full-random:
	$(call run_test,coherent_full_random,$(COH_SIM) -G SLOTS=16 -G LANES=16 --seed 7 +test=random +seed=7 \
		$(call SIM_RANDOM_INIT,bw_coherent,7))

# Coverage of every case on the reduced build, which shares one build. The
# weak-path case stays out, because it is fifteen runs of 45 periods.
COH_COV_CASES := $(filter-out weak_lock,$(COH_CASES))
COV_TESTS += $(foreach case,$(COH_COV_CASES),coherent_$(case))
define coherent_coverage
COV_SOURCES_coherent_$(1) := $$(COH_SOURCES) $$(COH_CHECKERS) $$(COH_TB) -G SLOTS=4 -G LANES=4
COV_PLUSARGS_coherent_$(1) := +test=$(1) +seed=5 +episodes=150
COV_SEED_coherent_$(1) := 5
endef
$(foreach case,$(COH_COV_CASES),$(eval $(call coherent_coverage,$(case))))

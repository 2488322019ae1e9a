# Record writer

DMA_SOURCES := -f rtl/dma.f rtl/dma/bw_dma_checker.sv
DMA_SIM = $(SIM_RUN) -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f +incdir+rtl/include \
	$(DMA_SOURCES) dv/unit/dma/tb_bw_dma.sv --top tb_bw_dma

DMA_CASES := random full_ring priority wrap drain_error path_error stopped_path restart restart_beat cut short done_with_bin reset late_rings \
	path_fifo snap_fifo coh coh_full_ring coh_error coh_restart coh_priority coh_random
DMA_FIVE_CASES := cov_random cov_fifo cov_reset cov_priority
DMA_FIVE_SEEDS := 5 7 9
DMA_TESTS := $(foreach case,$(DMA_CASES) $(DMA_FIVE_CASES),test-dma-$(case)) test-dma-full test-dma-cov \
	test-dma-cov-after-reset $(foreach seed,$(DMA_FIVE_SEEDS),test-dma-cov_random-$(seed)) \
	test-dma-cov_random-full

UNIT_TESTS += test-dma
.PHONY: test-dma $(DMA_TESTS)
test-dma: $(DMA_TESTS)

# Reduced build, one case each, from a random start state
define dma_case
test-dma-$(1):
	$$(call run_test,dma_$(1),$$(DMA_SIM) -G SLOTS=4 --seed 3 +test=$(1) +seed=3 $$(call SIM_RANDOM_INIT,bw_dma,3))
endef
$(foreach case,$(DMA_CASES) $(DMA_FIVE_CASES),$(eval $(call dma_case,$(case))))

# All five channels with errors and restarts, on more seeds
define dma_five_seed
test-dma-cov_random-$(1):
	$$(call run_test,dma_cov_random_$(1),$$(DMA_SIM) -G SLOTS=4 --seed $(1) +test=cov_random +seed=$(1) \
		$$(call SIM_RANDOM_INIT,bw_dma,$(1)))
endef
$(foreach seed,$(DMA_FIVE_SEEDS),$(eval $(call dma_five_seed,$(seed))))

test-dma-cov_random-full:
	$(call run_test,dma_cov_random_full,$(DMA_SIM) -G SLOTS=16 --seed 11 +test=cov_random +seed=11 \
		$(call SIM_RANDOM_INIT,bw_dma,11))

# Full build, random traffic
test-dma-full:
	$(call run_test,dma_full,$(DMA_SIM) -G SLOTS=16 --seed 11 +test=random +seed=11 $(call SIM_RANDOM_INIT,bw_dma,11))

# Covariance records on channel 4, with the other channels closed
test-dma-cov:
	$(call run_test,dma_cov,$(SIM_RUN) -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f +incdir+rtl/include \
		$(DMA_SOURCES) dv/unit/dma/tb_bw_dma_cov.sv --top tb_bw_dma_cov --seed 5)

# A covariance record from the first clock after reset
test-dma-cov-after-reset:
	$(call run_test,dma_cov_after_reset,$(SIM_RUN) -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f \
		+incdir+rtl/include $(DMA_SOURCES) dv/unit/dma/tb_bw_dma_cov.sv --top tb_bw_dma_cov --seed 5 \
		+after_reset)

# Coverage of every case on the reduced build, which shares one build
COV_TESTS += $(foreach case,$(DMA_CASES),dma_$(case))
define dma_coverage
COV_SOURCES_dma_$(1) := -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f +incdir+rtl/include \
	$$(DMA_SOURCES) dv/unit/dma/tb_bw_dma.sv --top tb_bw_dma -G SLOTS=4
COV_PLUSARGS_dma_$(1) := +test=$(1) +seed=3
COV_SEED_dma_$(1) := 3
endef
$(foreach case,$(DMA_CASES),$(eval $(call dma_coverage,$(case))))

COV_TESTS += dma_cov
COV_SOURCES_dma_cov := -f rtl/common.f -f rtl/macros.f -f rtl/common_sva.f +incdir+rtl/include \
	$(DMA_SOURCES) dv/unit/dma/tb_bw_dma_cov.sv --top tb_bw_dma_cov
COV_SEED_dma_cov := 5

# Inverse transform and delay window unit

IFFT_SOURCES := -f rtl/common.f -f rtl/common_sva.f -f rtl/macros.f -f rtl/xform/xform.f rtl/ifft/bw_ifft.v \
	rtl/ifft/bw_ifft_checker.sv
IFFT_SIM = $(SIM_RUN) $(IFFT_SOURCES) dv/unit/ifft/tb_bw_ifft.sv dv/unit/ifft/bw_ifft_model.cpp \
	--top tb_bw_ifft

IFFT_TESTS := test-ifft-reduced test-ifft-sizes test-ifft-full

UNIT_TESTS += test-ifft
.PHONY: test-ifft $(IFFT_TESTS)
test-ifft: $(IFFT_TESTS)

# Reduced build, every bin of N = 1024 alone
test-ifft-reduced:
	$(call run_test,ifft_reduced,$(IFFT_SIM) -G SLOTS=4 -G LOG2N_MAX=10 -G SEED=1 --seed 1 $(call SIM_RANDOM_INIT,bw_ifft,1))

# Every size, with four slots
test-ifft-sizes:
	$(call run_test,ifft_sizes,$(IFFT_SIM) -G SLOTS=4 -G LOG2N_MAX=12 -G TONE_FRAMES=16 -G SEED=2 --seed 2 $(call SIM_RANDOM_INIT,bw_ifft,2))

# Shipped build, 16 slots
test-ifft-full:
	$(call run_test,ifft_full,$(IFFT_SIM) -G SLOTS=16 -G LOG2N_MAX=12 -G TONE_FRAMES=4 -G SEED=3 --seed 3 $(call SIM_RANDOM_INIT,bw_ifft,3))

# Coverage on four slots at every size, which reaches the radix-2 last stage
COV_TESTS += ifft_sizes
COV_SOURCES_ifft_sizes := $(IFFT_SOURCES) dv/unit/ifft/tb_bw_ifft.sv dv/unit/ifft/bw_ifft_model.cpp \
	--top tb_bw_ifft -G SLOTS=4 -G LOG2N_MAX=12 -G TONE_FRAMES=16 -G SEED=2
COV_SEED_ifft_sizes := 2

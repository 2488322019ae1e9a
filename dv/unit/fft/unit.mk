# Forward transform unit

FFT_SOURCES := -f rtl/common.f -f rtl/common_sva.f -f rtl/macros.f -f rtl/xform/xform.f rtl/fft/bw_fft.v \
	rtl/fft/bw_fft_checker.sv
FFT_SIM = $(SIM_RUN) $(FFT_SOURCES) dv/unit/fft/tb_bw_fft.sv dv/unit/fft/bw_fft_model.cpp \
	--top tb_bw_fft

FFT_TESTS := test-fft-reduced test-fft-sizes test-fft-full

UNIT_TESTS += test-fft
.PHONY: test-fft $(FFT_TESTS)
test-fft: $(FFT_TESTS)

# Reduced build, a tone on every bin of N = 1024
test-fft-reduced:
	$(call run_test,fft_reduced,$(FFT_SIM) -G LANES=4 -G LOG2N_MAX=10 -G SEED=1 --seed 1 $(call SIM_RANDOM_INIT,bw_fft,1))

# Every size, with four lanes
test-fft-sizes:
	$(call run_test,fft_sizes,$(FFT_SIM) -G LANES=4 -G LOG2N_MAX=12 -G TONE_FRAMES=16 -G SEED=2 --seed 2 $(call SIM_RANDOM_INIT,bw_fft,2))

# Shipped build, 16 lanes
test-fft-full:
	$(call run_test,fft_full,$(FFT_SIM) -G LANES=16 -G LOG2N_MAX=12 -G TONE_FRAMES=4 -G SEED=3 --seed 3 $(call SIM_RANDOM_INIT,bw_fft,3))

# Coverage on four lanes at every size, which reaches the radix-2 first stage
COV_TESTS += fft_sizes
COV_SOURCES_fft_sizes := $(FFT_SOURCES) dv/unit/fft/tb_bw_fft.sv dv/unit/fft/bw_fft_model.cpp \
	--top tb_bw_fft -G LANES=4 -G LOG2N_MAX=12 -G TONE_FRAMES=16 -G SEED=2
COV_SEED_fft_sizes := 2

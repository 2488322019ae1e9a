# Coverage scenarios
#
# Top-level tests that reach cover points which no other test reaches in the
# block's own instances. They compare with the model like every other test,
# belong to test-top and so to make test, and run again under make coverage.

COVER_NAMES := control fifo saturation snapshot unmask
COVER_TOP_TESTS := $(addprefix test-top-cov-,$(COVER_NAMES))

# Back-to-back control accesses, a refused codebook write and a window cut short
test-top-cov-control:
	$(call run_test,top_cov_control,sh -c "$(call top_sim,cov_control,reduced,cov_control,21)")

# Path FIFO filled by a host memory blackout, then emptied while records arrive
test-top-cov-fifo:
	$(call run_test,top_cov_fifo,sh -c "$(call top_sim,cov_fifo,reduced,cov_fifo,22)")

# Saturated window rounding in the inverse transform, frame starts during a weight load
test-top-cov-saturation:
	$(call run_test,top_cov_saturation,sh -c "$(call top_sim,cov_saturation,reduced,cov_saturation,23)")

# Snapshot FIFO filled behind a held address channel, then emptied while snapshots arrive
test-top-cov-snapshot:
	$(call run_test,top_cov_snapshot,sh -c "$(call top_sim,cov_snapshot,reduced,cov_snapshot,24)")

# Host unmasks of a lane in the clocks around its mask
test-top-cov-unmask:
	$(call run_test,top_cov_unmask,sh -c "$(call top_sim,cov_unmask,reduced,cov_unmask,25)")

$(eval $(call top_cov,cov_control,reduced,cov_control,21))
$(eval $(call top_cov,cov_fifo,reduced,cov_fifo,22))
$(eval $(call top_cov,cov_saturation,reduced,cov_saturation,23))
$(eval $(call top_cov,cov_snapshot,reduced,cov_snapshot,24))
$(eval $(call top_cov,cov_unmask,reduced,cov_unmask,25))

.PHONY: $(COVER_TOP_TESTS)
test-top: $(COVER_TOP_TESTS)

# Runs left out of make coverage. Each reached no line, branch or cover point
# that the remaining runs miss, and each had a build of its own, so leaving it
# out saves that build. The smaller build of the same unit stays in.
COV_DROPPED += top_exact_full_1k ingress_full

# The solver testbench's coverage build is left out. Verilator writes its
# initial block as one coroutine of about six million lines, whose compile
# did not finish within the 20-minute build limit of the test command. Its
# tests run in the simulator, and the top-level runs of the reduced build
# reach the solver's lines.
COV_DROPPED += $(foreach case,$(NULL_CASES) $(NULL_CORNER_CASES),null_$(case))

# Transform tests whose runs take minutes, built with optimization. Without
# it their builds took 114 and 109 s instead of 227 and 193 s, but the runs
# of fft_sizes and ifft_sizes grew from 85 and 95 s to 433 and 377 s.
COV_OPTIMIZE_fft_sizes := 1
COV_OPTIMIZE_ifft_sizes := 1

# The coherent unit's cases, which share one build, also built with
# optimization. The build took 226 s of processor time instead of 81 s, but
# the runs other than random took 69 s instead of 444 s, and coherent_reference
# alone 41 s instead of 251 s. The coverage data of every run is the same.
$(foreach case,$(COH_COV_CASES),$(eval COV_OPTIMIZE_coherent_$(case) := 1))

# The top-level build, which about 80 runs share, with its design compiled at
# -O1. The build took 278 s of processor time instead of 163 s, and its runs
# a quarter to a third of their time (smoke 2.6 s instead of 8.7 s, random_16
# 3.6 s instead of 16.2 s), with the same coverage data.
$(foreach test,$(filter top_%,$(COV_TESTS)),$(eval COV_LEVEL_$(test) := -O1))

# Top-level tests that make ci runs once, under Verilator with coverage, in
# place of the simulator of record (see COV_SHARE_RUNS in the Makefile). They
# are the reduced build's logic cases. The simulator of record still runs the
# full build's tests, the tests with a float chain or a comparison step, the
# smoke and bit-exact reduced tests, and make test runs every test in it.
COV_SHARED_TOP := top_corner_% top_random_% top_coh_% top_covar_% top_cov_%

# Tests that keep their run in the simulator in make ci, because their checks
# need four states: a reset in mid-traffic with accesses in the first clocks
# after it, reset values, and the clocks of irq. Drawn covariance seeds 4 and
# 5 draw a reset.
COV_FOUR_STATE := $(foreach test,$(COV_TESTS),$(if $(findstring reset,$(test)),$(test))) \
	top_corner_irq_clear top_corner_irq_clocks top_random_covar_4 top_random_covar_5

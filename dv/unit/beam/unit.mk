# Beamforming unit

BEAM_SOURCES := -f rtl/beam.f
BEAM_CHECKERS := rtl/beam/bw_beam_checker.sv
BEAM_SIM = $(SIM_RUN) -f rtl/common.f -f rtl/macros.f $(BEAM_SOURCES) $(BEAM_CHECKERS) \
	dv/unit/beam/tb_bw_beam.sv --top tb_bw_beam

BEAM_TESTS := test-beam-reduced test-beam-reduced-seed test-beam-full

UNIT_TESTS += test-beam
.PHONY: test-beam $(BEAM_TESTS)
test-beam: $(BEAM_TESTS)

# Reduced build on two seeds, then the shipped size at every N
test-beam-reduced:
	$(call run_test,beam_reduced,$(BEAM_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 1 $(call SIM_RANDOM_INIT,bw_beam,1))

test-beam-reduced-seed:
	$(call run_test,beam_reduced_seed,$(BEAM_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 7 $(call SIM_RANDOM_INIT,bw_beam,7))

test-beam-full:
	$(call run_test,beam_full,$(BEAM_SIM) -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12 --seed 2 $(call SIM_RANDOM_INIT,bw_beam,2))

COV_TESTS += beam_reduced
COV_SOURCES_beam_reduced := -f rtl/common.f -f rtl/macros.f $(BEAM_SOURCES) $(BEAM_CHECKERS) \
	dv/unit/beam/tb_bw_beam.sv --top tb_bw_beam -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
COV_SEED_beam_reduced := 1

# Adapted weights: set banks, the loader's choice, the host window and the
# solver's codebook reads, on both builds
BEAM_SETS_SIM = $(SIM_RUN) -f rtl/common.f -f rtl/macros.f $(BEAM_SOURCES) $(BEAM_CHECKERS) \
	dv/unit/beam/tb_bw_beam_sets.sv --top tb_bw_beam_sets
BEAM_SETS_TESTS := test-beam-sets-reduced test-beam-sets-full
UNIT_TESTS += $(BEAM_SETS_TESTS)
.PHONY: $(BEAM_SETS_TESTS)

test-beam-sets-reduced:
	$(call run_test,beam_sets_reduced,$(BEAM_SETS_SIM) -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10 --seed 1 +seed=1 \
		$(call SIM_RANDOM_INIT,bw_beam,1))

test-beam-sets-full:
	$(call run_test,beam_sets_full,$(BEAM_SETS_SIM) -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12 --seed 2 +seed=2 \
		$(call SIM_RANDOM_INIT,bw_beam,2))

COV_TESTS += beam_sets_reduced
COV_SOURCES_beam_sets_reduced := -f rtl/common.f -f rtl/macros.f $(BEAM_SOURCES) $(BEAM_CHECKERS) \
	dv/unit/beam/tb_bw_beam_sets.sv --top tb_bw_beam_sets -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
COV_PLUSARGS_beam_sets_reduced := +seed=1
COV_SEED_beam_sets_reduced := 1

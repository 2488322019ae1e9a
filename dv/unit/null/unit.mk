# Nulling solver unit

NULL_OUT := $(TEST_DIR)/null
NULL_SOURCES := -f rtl/common.f -f rtl/macros.f -f rtl/null.f -f rtl/common_sva.f -f rtl/null_sva.f
NULL_TB := +incdir+dv/models +incdir+dv/unit/null dv/unit/null/tb_bw_null_pivot_monitor.sv dv/unit/null/tb_bw_null.sv dv/unit/null/bw_null_stimulus.cpp dv/models/bw_solver.cpp \
	--top tb_bw_null
NULL_SIM = $(SIM_RUN) $(NULL_SOURCES) $(NULL_TB)

NULL_CASES := pair well interferers ill masked zero saturate extremes identity random clocks back_to_back ownership discard discard_done reset
NULL_CORNER_CASES := discard_handover discard_last_write discard_fallback handover_done port_phase port_storm \
	accuracy_strong accuracy_rank2 reset_early reset_late fallback_reasons singular busy_long first_read \
	discard_trace discard_handover_solving discard_pivot clamps schedule loading
NULL_REDUCED_CASES := well masked masks_low masks_high
NULL_SEEDS := 7 11
NULL_TESTS := test-null-solver-selftest test-null-reference-accuracy \
	$(foreach case,$(NULL_CASES) $(NULL_CORNER_CASES),test-null-$(case)) \
	$(foreach seed,$(NULL_SEEDS),test-null-well-$(seed) test-null-random-$(seed)) \
	$(foreach case,$(NULL_REDUCED_CASES),test-null-reduced-$(case))

UNIT_TESTS += test-null
.PHONY: test-null $(NULL_TESTS)
test-null: $(NULL_TESTS)

# Solver reference alone: tables, worked example, Newton steps, scale invariance
test-null-solver-selftest:
	@mkdir -p $(NULL_OUT)
	$(call run_test,null_solver_selftest,sh -c "g++ -O2 -std=c++17 -Idv/models \
		-o $(NULL_OUT)/solver_selftest dv/models/bw_solver_selftest.cpp dv/models/bw_solver.cpp \
		&& $(NULL_OUT)/solver_selftest")

# Solver reference on the testbench's rounds against float64, without the RTL
test-null-reference-accuracy:
	@mkdir -p $(NULL_OUT)
	$(call run_test,null_reference_accuracy,sh -c "g++ -O2 -std=c++17 -Idv/models \
		-o $(NULL_OUT)/reference_accuracy dv/unit/null/bw_null_accuracy.cpp dv/unit/null/bw_null_stimulus.cpp \
		dv/models/bw_solver.cpp && $(NULL_OUT)/reference_accuracy")

# Full build, one case each, from a random start state
define null_case
test-null-$(1):
	$$(call run_test,null_$(1),$$(NULL_SIM) -G LANES=16 --seed 3 +test=$(1) +seed=3 \
		$$(call SIM_RANDOM_INIT,bw_null,3))
endef
$(foreach case,$(NULL_CASES) $(NULL_CORNER_CASES),$(eval $(call null_case,$(case))))

# More seeds of the well-conditioned and random rounds
define null_seed
test-null-well-$(1):
	$$(call run_test,null_well_$(1),$$(NULL_SIM) -G LANES=16 --seed $(1) +test=well +seed=$(1) \
		$$(call SIM_RANDOM_INIT,bw_null,$(1)))

test-null-random-$(1):
	$$(call run_test,null_random_$(1),$$(NULL_SIM) -G LANES=16 --seed $(1) +test=random +seed=$(1) \
		$$(call SIM_RANDOM_INIT,bw_null,$(1)))
endef
$(foreach seed,$(NULL_SEEDS),$(eval $(call null_seed,$(seed))))

# Reduced build of four elements
define null_reduced
test-null-reduced-$(1):
	$$(call run_test,null_reduced_$(1),$$(NULL_SIM) -G LANES=4 --seed $(2) +test=$(1) +seed=$(2) \
		$$(call SIM_RANDOM_INIT,bw_null,$(2)))
endef
$(eval $(call null_reduced,well,4))
$(eval $(call null_reduced,masked,5))
$(eval $(call null_reduced,masks_low,6))
$(eval $(call null_reduced,masks_high,6))

# Coverage of every case on the full build, which shares one build
COV_TESTS += $(foreach case,$(NULL_CASES) $(NULL_CORNER_CASES),null_$(case))
define null_coverage
COV_SOURCES_null_$(1) := $$(NULL_SOURCES) $$(NULL_TB) -G LANES=16
COV_PLUSARGS_null_$(1) := +test=$(1) +seed=3
COV_SEED_null_$(1) := 3
endef
$(foreach case,$(NULL_CASES) $(NULL_CORNER_CASES),$(eval $(call null_coverage,$(case))))

# Top-level tests

TOP_DV_DIR := $(BUILD)/dv
TOP_DV_TB := dv/tb/bw_tb_regs_pkg.sv dv/tb/bw_tb_axil_if.sv dv/tb/bw_tb_pkg.sv \
	dv/tb/bw_tb_port_checker.sv dv/tb/bw_tb.sv
TOP_DV_MODELS := dv/models/bw_dpi.cpp dv/models/bw_dram.cpp dv/models/bw_channel.cpp \
	dv/models/bw_scenario.cpp dv/models/bw_model.cpp dv/models/bw_dsp.cpp dv/models/bw_check.cpp
TOP_DV_CASES := dv/tests/cases
TOP_SIM = $(SIM_RUN) -f $(TOP_LIST) -f $(MACRO_LIST) -f $(SVA_LIST) $(TOP_DV_TB) $(TOP_DV_MODELS) \
	-Idv/models --top bw_tb
TOP_PARAMS_reduced := -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
TOP_PARAMS_full := -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12
FLOAT_CHAIN := python3 dv/models/bw_float_chain.py
TOP_STEPS := dv/models/bw_steps.sh

# $(call top_sim,test,build,scenario,seed)
top_sim = mkdir -p $(TOP_DV_DIR)/$(1) && $(TOP_SIM) $(TOP_PARAMS_$(2)) --seed $(4) \
	$(call SIM_RANDOM_INIT,bw_top,$(4)) +SCN=$(TOP_DV_CASES)/$(3).scn +TEST=$(1) +OUT=$(TOP_DV_DIR)/$(1)

# Harness self-tests, which need no RTL
TOP_SELFTESTS := test-top-model-selftest test-top-dram-selftest

test-top-model-selftest:
	@mkdir -p $(TOP_DV_DIR)
	$(call run_test,top_model_selftest,sh -c "g++ -O2 -std=c++17 -Idv/models -o $(TOP_DV_DIR)/model_selftest \
		dv/models/bw_model_selftest.cpp dv/models/bw_dsp.cpp dv/models/bw_channel.cpp dv/models/bw_scenario.cpp \
		&& $(TOP_DV_DIR)/model_selftest")

test-top-dram-selftest:
	$(call run_test,top_dram_selftest,$(SIM_RUN) dv/tb/bw_dram_selftest.sv dv/models/bw_dpi.cpp \
		dv/models/bw_dram.cpp dv/models/bw_channel.cpp dv/models/bw_scenario.cpp -Idv/models \
		--top bw_dram_selftest +SCN=$(TOP_DV_CASES)/dram_selftest.scn)

# Smoke and the bit-exact main path
TOP_MAIN := test-top-smoke test-top-exact-reduced-1k test-top-exact-full-1k test-top-exact-full-2k \
	test-top-exact-full-4k

test-top-smoke:
	$(call run_test,top_smoke,sh -c "$(call top_sim,smoke,reduced,smoke,1)")

test-top-exact-reduced-1k:
	$(call run_test,top_exact_reduced_1k,sh -c "$(call top_sim,exact_reduced_1k,reduced,exact_reduced_1k,2)")

test-top-exact-full-1k:
	$(call run_test,top_exact_full_1k,sh -c "$(call top_sim,exact_full_1k,full,exact_full_1k,3)")

test-top-exact-full-2k:
	$(call run_test,top_exact_full_2k,sh -c "$(call top_sim,exact_full_2k,full,exact_full_2k,4)")

test-top-exact-full-4k:
	$(call run_test,top_exact_full_4k,sh -c "$(call top_sim,exact_full_4k,full,exact_full_4k,5)")

# Targets and invariants
TOP_TARGETS := test-top-throughput-4k test-top-accuracy-4k test-top-floor test-top-tone test-top-drain-4k

test-top-throughput-4k:
	$(call run_test,top_throughput_4k,sh -c "$(call top_sim,throughput_4k,full,throughput_4k,6)")

test-top-accuracy-4k:
	$(call run_test,top_accuracy_4k,$(TOP_STEPS) "$(call top_sim,accuracy_4k,full,accuracy_4k,7)" \
		"$(FLOAT_CHAIN) $(TOP_DV_DIR)/accuracy_4k --report $(TOP_DV_DIR)/accuracy_4k/figures.txt")

test-top-floor:
	$(call run_test,top_floor,$(TOP_STEPS) "$(call top_sim,floor,reduced,floor,8)" \
		"$(FLOAT_CHAIN) $(TOP_DV_DIR)/floor --floor --report $(TOP_DV_DIR)/floor/figures.txt")

test-top-tone:
	$(call run_test,top_tone,$(TOP_STEPS) "$(call top_sim,tone_off,reduced,tone_off,9)" \
		"$(call top_sim,tone_on,reduced,tone_on,9)" \
		"python3 dv/models/bw_tone_compare.py $(TOP_DV_DIR)/tone_off $(TOP_DV_DIR)/tone_on")

test-top-drain-4k:
	$(call run_test,top_drain_4k,sh -c "$(call top_sim,drain_4k,full,drain_4k,10)")

# Corner cases, reduced build
TOP_CORNER_NAMES := dropout_last trigger_early trigger_early_slip swap_root tone_between tone_guard drain_error saturation \
	reset_mid backpressure slverr decerr
TOP_CORNERS := $(addprefix test-top-corner-,$(TOP_CORNER_NAMES))

$(TOP_CORNERS): test-top-corner-%:
	$(call run_test,top_corner_$*,sh -c "$(call top_sim,$*,reduced,$*,11)")

TOP_TESTS := $(TOP_SELFTESTS) $(TOP_MAIN) $(TOP_TARGETS) $(TOP_CORNERS)
.PHONY: test-top $(TOP_TESTS)
test-top: $(TOP_TESTS)

# The same testbench under Verilator, with line, branch and user coverage, outside test-top
TOP_VERILATOR_DIR := $(TOP_DV_DIR)/verilator
TOP_VERILATOR_FLAGS := --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint \
	-Wno-style -j $(JOBS) --output-split 20000 --top-module bw_tb -CFLAGS "-std=c++17 -O0 -I$(CURDIR)/dv/models"

# $(call top_verilate,build)
top_verilate = mkdir -p $(TOP_VERILATOR_DIR)/$(1) && verilator $(TOP_VERILATOR_FLAGS) $(subst -G ,-G,$(TOP_PARAMS_$(1))) \
	--Mdir $(TOP_VERILATOR_DIR)/$(1) -o bw_tb -f $(TOP_LIST) -f $(MACRO_LIST) -f $(SVA_LIST) $(TOP_DV_TB) \
	$(addprefix $(CURDIR)/,$(TOP_DV_MODELS))

.PHONY: cover-top-build-reduced cover-top-build-full
cover-top-build-reduced:
	$(call top_verilate,reduced)

cover-top-build-full:
	$(call top_verilate,full)

# $(call top_cover,test,build,scenario,seed)
top_cover = mkdir -p $(TOP_VERILATOR_DIR)/$(1) && $(TOP_VERILATOR_DIR)/$(2)/bw_tb +verilator+seed+$(4) \
	+verilator+rand+reset+2 +verilator+error+limit+1000 +SCN=$(TOP_DV_CASES)/$(3).scn +TEST=$(1) +OUT=$(TOP_VERILATOR_DIR)/$(1) \
	+verilator+coverage+file+$(TOP_VERILATOR_DIR)/$(1)/coverage.dat

.PHONY: cover-top-smoke
cover-top-smoke: cover-top-build-reduced
	$(call top_cover,smoke,reduced,smoke,1)

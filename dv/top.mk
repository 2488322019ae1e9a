# Top-level tests

TOP_DV_TB := dv/tb/bw_tb_regs_pkg.sv dv/tb/bw_tb_axil_if.sv dv/tb/bw_tb_pkg.sv \
	dv/tb/bw_tb_port_checker.sv dv/tb/bw_tb.sv
TOP_DV_MODELS := dv/models/bw_dpi.cpp dv/models/bw_dram.cpp dv/models/bw_channel.cpp \
	dv/models/bw_scenario.cpp dv/models/bw_random.cpp dv/models/bw_model.cpp dv/models/bw_dsp.cpp \
	dv/models/bw_check.cpp dv/models/bw_coherent_dump.cpp dv/models/bw_interferer.cpp dv/models/bw_cov_model.cpp \
	dv/models/bw_solver.cpp
TOP_DV_CASES := dv/tests/cases
# Monitors bound into units by their ports, left out of the gate-level runs
TOP_DV_MONITORS := dv/tb/bw_tb_solver_monitor.sv
TOP_SOURCES := -f $(TOP_LIST) -f $(MACRO_LIST) -f $(SVA_LIST) $(TOP_DV_TB) $(TOP_DV_MONITORS) $(TOP_DV_MODELS) \
	-Idv/models --top bw_tb
TOP_PARAMS_reduced := -G LANES=4 -G SLOTS=4 -G LOG2N_MAX=10
TOP_PARAMS_full := -G LANES=16 -G SLOTS=16 -G LOG2N_MAX=12
FLOAT_CHAIN := python3 dv/models/bw_float_chain.py
TOP_STEPS := dv/models/bw_steps.sh

# Each run keeps its data in $(TEST_DIR)/top_<run>/
top_out = $(TEST_DIR)/top_$(1)

# $(call top_plusargs,run,scenario)
top_plusargs = +SCN=$(TOP_DV_CASES)/$(2).scn +TEST=$(1) +OUT=$(call top_out,$(1))

# $(call top_sim,run,build,scenario,seed[,plusargs])
top_sim = mkdir -p $(call top_out,$(1)) && $(SIM_RUN) $(TOP_SOURCES) $(TOP_PARAMS_$(2)) --seed $(4) \
	$(call SIM_RANDOM_INIT,bw_top,$(4)) $(call top_plusargs,$(1),$(3)) $(5)

# $(call top_cov,run,build,scenario,seed[,plusargs]) lists one run for the coverage target
define top_cov
COV_TESTS += top_$(1)
COV_SOURCES_top_$(1) := $(TOP_SOURCES) $(TOP_PARAMS_$(2))
COV_PLUSARGS_top_$(1) = +SCN=$(TOP_DV_CASES)/$(3).scn +TEST=$(1) +OUT=$$(COV_DIR)/top_$(1) $(5)
COV_SEED_top_$(1) := $(4)
endef

# Harness self-tests, which need no RTL
TOP_SELFTESTS := test-top-model-selftest test-top-dram-selftest test-top-interferer-selftest test-top-mvdr-selftest

test-top-model-selftest:
	@mkdir -p $(call top_out,model_selftest)
	$(call run_test,top_model_selftest,sh -c "g++ -O2 -std=c++17 -Idv/models \
		-o $(call top_out,model_selftest)/model_selftest dv/models/bw_model_selftest.cpp dv/models/bw_dsp.cpp \
		dv/models/bw_channel.cpp dv/models/bw_interferer.cpp dv/models/bw_scenario.cpp dv/models/bw_model.cpp \
		dv/models/bw_cov_model.cpp dv/models/bw_solver.cpp dv/models/bw_dram.cpp && \
		$(call top_out,model_selftest)/model_selftest")

test-top-interferer-selftest:
	@mkdir -p $(call top_out,interferer_selftest)
	$(call run_test,top_interferer_selftest,sh -c "g++ -O2 -std=c++17 -Idv/models \
		-o $(call top_out,interferer_selftest)/interferer_selftest dv/models/bw_interferer_selftest.cpp \
		dv/models/bw_channel.cpp dv/models/bw_interferer.cpp dv/models/bw_scenario.cpp && \
		$(call top_out,interferer_selftest)/interferer_selftest")

test-top-mvdr-selftest:
	$(call run_test,top_mvdr_selftest,python3 dv/models/bw_mvdr.py --selftest)

test-top-dram-selftest:
	$(call run_test,top_dram_selftest,$(SIM_RUN) dv/tb/bw_dram_selftest.sv dv/models/bw_dpi.cpp \
		dv/models/bw_dram.cpp dv/models/bw_channel.cpp dv/models/bw_interferer.cpp dv/models/bw_scenario.cpp \
		dv/models/bw_random.cpp \
		-Idv/models --top bw_dram_selftest +SCN=$(TOP_DV_CASES)/dram_selftest.scn)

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

$(eval $(call top_cov,smoke,reduced,smoke,1))
$(eval $(call top_cov,exact_reduced_1k,reduced,exact_reduced_1k,2))
$(eval $(call top_cov,exact_full_1k,full,exact_full_1k,3))

# Compile the full build without optimization, because the optimized build ran past the time limit
COV_SOURCES_top_exact_full_1k += -CFLAGS -O0 --output-split 20000

# Targets and invariants. The drain at N = 1,024 and 2,048 is measured, not held to a target.
TOP_TARGETS := test-top-throughput-4k test-top-accuracy-4k test-top-floor test-top-tone test-top-drain-4k \
	test-top-drain-1k test-top-drain-2k test-top-tone-overflow-162 test-top-tone-overflow-270 \
	test-top-tone-overflow-602 test-top-tone-overflow-744 test-top-tone-overflow-l127-1k \
	test-top-tone-overflow-l509-2k

test-top-throughput-4k:
	$(call run_test,top_throughput_4k,sh -c "$(call top_sim,throughput_4k,full,throughput_4k,6)")

test-top-accuracy-4k:
	$(call run_test,top_accuracy_4k,$(TOP_STEPS) "$(call top_sim,accuracy_4k,full,accuracy_4k,7)" \
		"$(FLOAT_CHAIN) $(call top_out,accuracy_4k) --report $(call top_out,accuracy_4k)/figures.txt")

test-top-floor:
	$(call run_test,top_floor,$(TOP_STEPS) "$(call top_sim,floor,reduced,floor,8)" \
		"$(FLOAT_CHAIN) $(call top_out,floor) --floor --report $(call top_out,floor)/figures.txt")

test-top-tone:
	$(call run_test,top_tone,$(TOP_STEPS) "$(call top_sim,tone_off,reduced,tone_off,9)" \
		"$(call top_sim,tone_on,reduced,tone_on,9)" \
		"python3 dv/models/bw_tone_compare.py $(call top_out,tone_off) $(call top_out,tone_on)")

# A tone that overflows the transform until the canceller holds it, against the same channel without the
# tone in its own run. The tone starts in period number 6, and the periods from TONE_SETTLED on, which
# leave the canceller a few periods, are measured and must all be valid.
TONE_SETTLED := 14
tone_overflow_compare = python3 dv/models/bw_tone_compare.py $(call top_out,$(1)) $(call top_out,$(2)) \
	--first-period $(TONE_SETTLED) --all-valid

test-top-tone-overflow-744:
	$(call run_test,top_tone_overflow_744,$(TOP_STEPS) "$(call top_sim,tone_overflow_744_ref,reduced,tone_overflow_off,14)" \
		"$(call top_sim,tone_overflow_744,reduced,tone_overflow_744,14)" \
		"$(call tone_overflow_compare,tone_overflow_744_ref,tone_overflow_744)")

test-top-tone-overflow-162 test-top-tone-overflow-270 test-top-tone-overflow-602: test-top-tone-overflow-%:
	$(call run_test,top_tone_overflow_$*,$(TOP_STEPS) "$(call top_sim,tone_overflow_$*_ref,full,tone_overflow_off,15)" \
		"$(call top_sim,tone_overflow_$*,full,tone_overflow_$*,15)" \
		"$(call tone_overflow_compare,tone_overflow_$*_ref,tone_overflow_$*)")

# The same over a reference that fills part of the band, whose own lag-one correlation turns the lag-one
# angle by more than a bin. The canceller holds the tone from period 10 on, and the periods from
# TONE_PART_SETTLED to the last are measured.
TONE_PART_SETTLED := 11

test-top-tone-overflow-l127-1k test-top-tone-overflow-l509-2k: test-top-tone-overflow-l%:
	$(call run_test,top_tone_overflow_l$(subst -,_,$*),$(TOP_STEPS) \
		"$(call top_sim,tone_overflow_l$(subst -,_,$*)_ref,full,tone_overflow_l$(subst -,_,$*)_off,17)" \
		"$(call top_sim,tone_overflow_l$(subst -,_,$*),full,tone_overflow_l$(subst -,_,$*),17)" \
		"python3 dv/models/bw_tone_compare.py $(call top_out,tone_overflow_l$(subst -,_,$*)_ref) \
		$(call top_out,tone_overflow_l$(subst -,_,$*)) --first-period $(TONE_PART_SETTLED) --all-valid")

test-top-drain-4k:
	$(call run_test,top_drain_4k,sh -c "$(call top_sim,drain_4k,full,drain_4k,10)")

test-top-drain-1k:
	$(call run_test,top_drain_1k,sh -c "$(call top_sim,drain_1k,full,drain_1k,12)")

test-top-drain-2k:
	$(call run_test,top_drain_2k,sh -c "$(call top_sim,drain_2k,full,drain_2k,13)")

$(eval $(call top_cov,floor,reduced,floor,8))
$(eval $(call top_cov,tone_on,reduced,tone_on,9))
$(eval $(call top_cov,tone_overflow_744,reduced,tone_overflow_744,14))

# Corner cases, reduced build
TOP_CORNER_NAMES := dropout_last trigger_early trigger_early_slip swap_root tone_between tone_guard drain_error \
	saturation reset_mid backpressure slverr decerr table_full snapshot_slip reset_scale ingress_commit \
	disable_dc disable_tone dc_commit_zero \
	commit_edge trigger_edges drain_error_restart path_error_drain irq_clear reset_drain bank_refused \
	dropout_masked ring_full enable_edges errors_all epoch_commands commit_every table_full_commit irq_clocks \
	enable_trigger restart_error write_edges recip_edge bank_swap_disabled
TOP_CORNERS := $(addprefix test-top-corner-,$(TOP_CORNER_NAMES))

$(TOP_CORNERS): test-top-corner-%:
	$(call run_test,top_corner_$*,sh -c "$(call top_sim,corner_$*,reduced,$*,11)")

$(foreach name,$(TOP_CORNER_NAMES),$(eval $(call top_cov,corner_$(name),reduced,$(name),11)))

# Corner cases that need N = 2,048, full build
TOP_CORNER_FULL_NAMES := window_2k
TOP_CORNERS_FULL := $(addprefix test-top-corner-,$(TOP_CORNER_FULL_NAMES))

$(TOP_CORNERS_FULL): test-top-corner-%:
	$(call run_test,top_corner_$*,sh -c "$(call top_sim,corner_$*,full,$*,11)")

# Drawn scenarios on fixed seeds, six in the reduced build and one in the full build
TOP_RANDOM_SEEDS := 3 16 21 24 30 33 51 64
TOP_RANDOM_FULL_SEEDS := 5
TOP_RANDOM := $(addprefix test-top-random-,$(TOP_RANDOM_SEEDS)) \
	$(addprefix test-top-random-full-,$(TOP_RANDOM_FULL_SEEDS))

$(addprefix test-top-random-,$(TOP_RANDOM_SEEDS)): test-top-random-%:
	$(call run_test,top_random_$*,sh -c "$(call top_sim,random_$*,reduced,random,$*,+RANDOM=$*)")

$(addprefix test-top-random-full-,$(TOP_RANDOM_FULL_SEEDS)): test-top-random-full-%:
	$(call run_test,top_random_full_$*,sh -c "$(call top_sim,random_full_$*,full,random,$*,+RANDOM=$*)")

$(foreach seed,$(TOP_RANDOM_SEEDS),$(eval $(call top_cov,random_$(seed),reduced,random,$(seed),+RANDOM=$(seed))))

# Coherent averaging. Every run also writes the coherent ring for the float chain.
COH_CHAIN := python3 dv/models/bw_coherent_chain.py

# $(call coh_chain,run,scenario,checks)
coh_chain = $(COH_CHAIN) $(call top_out,$(1)) --scenario $(TOP_DV_CASES)/$(2).scn $(3) \
	--report $(call top_out,$(1))/figures.txt

# Bit-exact records in every tracker mode and the corner cases, reduced build
TOP_COH_NAMES := exact_off exact_fixed exact_tracking slip_commit_mask invalid ring_full restart reset \
	mode_change c1_k256 c4_slverr unlock quiet exact_reference reset_reference
TOP_COH := $(addprefix test-top-coh-,$(TOP_COH_NAMES))

$(TOP_COH): test-top-coh-%:
	$(call run_test,top_coh_$*,sh -c "$(call top_sim,coh_$*,reduced,coh_$*,31)")

# Coverage leaves out the block of 256 observations and the quiet periods, which add only run time
$(foreach name,$(filter-out c1_k256 quiet,$(TOP_COH_NAMES)),$(eval $(call top_cov,coh_$(name),reduced,coh_$(name),31)))

# Bit-exact records and corner cases that need 16 beams or N = 4,096, full build
TOP_COH_FULL_NAMES := exact_full c2_commit_k
TOP_COH_FULL := $(addprefix test-top-coh-,$(TOP_COH_FULL_NAMES)) test-top-coh-c3_epoch_drain

$(filter-out test-top-coh-c3_epoch_drain,$(TOP_COH_FULL)): test-top-coh-%:
	$(call run_test,top_coh_$*,sh -c "$(call top_sim,coh_$*,full,coh_$*,32)")

# The coherent records that wait behind the drain are measured without a limit
test-top-coh-c3_epoch_drain:
	$(call run_test,top_coh_c3_epoch_drain,$(TOP_STEPS) "$(call top_sim,coh_c3_epoch_drain,full,coh_c3_epoch_drain,32)" \
		"$(call coh_chain,coh_c3_epoch_drain,coh_c3_epoch_drain,--latency 0)")

# Targets measured by the coherent float chain and the tracker reads
TOP_COH_TARGETS := test-top-coh-throughput-4k test-top-coh-accuracy-4k test-top-coh-latency-4k test-top-coh-gain \
	test-top-coh-lock-5k-neg test-top-coh-lock-5k-pos test-top-coh-lock-2k-1k test-top-coh-c5-k1 \
	test-top-coh-c5-k1-reference \
	test-top-coh-lock-window-snr10 test-top-coh-lock-window-snr10-5k-neg test-top-coh-lock-window-snr10-5k-pos \
	test-top-coh-gain-window-snr10

test-top-coh-throughput-4k:
	$(call run_test,top_coh_throughput_4k,$(TOP_STEPS) "$(call top_sim,coh_throughput_4k,full,coh_throughput_4k,32)" \
		"$(call coh_chain,coh_throughput_4k,coh_throughput_4k,--latency 3)")

test-top-coh-accuracy-4k:
	$(call run_test,top_coh_accuracy_4k,$(TOP_STEPS) "$(call top_sim,coh_accuracy_4k,full,coh_accuracy_4k,33)" \
		"$(call coh_chain,coh_accuracy_4k,coh_accuracy_4k,--accuracy 45)")

test-top-coh-latency-4k:
	$(call run_test,top_coh_latency_4k,$(TOP_STEPS) "$(call top_sim,coh_latency_4k,full,coh_latency_4k,34)" \
		"$(call coh_chain,coh_latency_4k,coh_latency_4k,--latency 3)")

test-top-coh-gain:
	$(call run_test,top_coh_gain,$(TOP_STEPS) "$(call top_sim,coh_gain,reduced,coh_gain,35)" \
		"$(call coh_chain,coh_gain,coh_gain,--gain 11)")

test-top-coh-lock-5k-neg test-top-coh-lock-5k-pos: test-top-coh-lock-5k-%:
	$(call run_test,top_coh_lock_5k_$*,$(TOP_STEPS) "$(call top_sim,coh_lock_5k_$*,full,coh_lock_5k_$*,36)" \
		"$(call coh_chain,coh_lock_5k_$*,coh_lock_5k_$*,--lock 32 3)")

test-top-coh-lock-2k-1k test-top-coh-c5-k1 test-top-coh-c5-k1-reference: test-top-coh-%:
	$(call run_test,top_coh_$(subst -,_,$*),$(TOP_STEPS) \
		"$(call top_sim,coh_$(subst -,_,$*),reduced,coh_$(subst -,_,$*),37)" \
		"$(call coh_chain,coh_$(subst -,_,$*),coh_$(subst -,_,$*),--lock 32 3)")

# The path 10 dB above the mean noise of one period's window. The detector's error of a single window is
# far noisier than the tracker at that SNR, so the residual is the tracker phase against the carrier's.
WINDOW_SNR := --window-snr 10 1

# Every weak-path lock case runs on five channel seeds, each its own target, so that a failing seed shows
# alone. The target without a seed runs the scenario's own seed, the first of its list, which the
# -s<seed> name of that seed also reaches.
COH_WEAK_CASES := window_snr10 window_snr10_5k_neg window_snr10_5k_pos
COH_WEAK_SEEDS_window_snr10 := 226 301 302 303 304
COH_WEAK_SEEDS_window_snr10_5k_neg := 241 242 244 245 246
COH_WEAK_SEEDS_window_snr10_5k_pos := 243 244 245 246 247
COH_WEAK_BUILD_window_snr10 := reduced 37
COH_WEAK_BUILD_window_snr10_5k_neg := full 36
COH_WEAK_BUILD_window_snr10_5k_pos := full 36
coh_weak_name = test-top-coh-lock-$(subst _,-,$(1))

# $(call coh_weak_run,run,case[,plusargs])
coh_weak_run = $(call run_test,top_$(1),$(TOP_STEPS) \
	"$(call top_sim,$(1),$(word 1,$(COH_WEAK_BUILD_$(2))),coh_lock_$(2),$(word 2,$(COH_WEAK_BUILD_$(2))),$(3))" \
	"$(call coh_chain,$(1),coh_lock_$(2),$(WINDOW_SNR) --lock 32 3 --residual phase)")

# $(call coh_weak_targets,case) defines the case's target and one target per further seed
define coh_weak_targets
$(call coh_weak_name,$(1)):
	$$(call coh_weak_run,coh_lock_$(1),$(1))

$(call coh_weak_name,$(1))-s$(firstword $(COH_WEAK_SEEDS_$(1))): $(call coh_weak_name,$(1))

$(foreach seed,$(wordlist 2,$(words $(COH_WEAK_SEEDS_$(1))),$(COH_WEAK_SEEDS_$(1))),$(call coh_weak_name,$(1))-s$(seed)):
	$$(call coh_weak_run,coh_lock_$(1)_s$$(subst $(call coh_weak_name,$(1))-s,,$$@),$(1),+CHANNEL_SEED=$$(subst $(call coh_weak_name,$(1))-s,,$$@))
endef
$(foreach case,$(COH_WEAK_CASES),$(eval $(call coh_weak_targets,$(case))))

TOP_COH_WEAK_SEEDS := $(foreach case,$(COH_WEAK_CASES),$(foreach seed,$(wordlist 2,$(words \
	$(COH_WEAK_SEEDS_$(case))),$(COH_WEAK_SEEDS_$(case))),$(call coh_weak_name,$(case))-s$(seed)))
TOP_COH_WEAK_ALIASES := $(foreach case,$(COH_WEAK_CASES),$(call coh_weak_name,$(case))-s$(firstword \
	$(COH_WEAK_SEEDS_$(case))))

test-top-coh-gain-window-snr10:
	$(call run_test,top_coh_gain_window_snr10,$(TOP_STEPS) \
		"$(call top_sim,coh_gain_window_snr10,reduced,coh_gain_window_snr10,35)" \
		"$(call coh_chain,coh_gain_window_snr10,coh_gain_window_snr10,$(WINDOW_SNR) --gain 11)")

# Drawn scenarios with coherent averaging on top, reduced build
TOP_RANDOM_COH_SEEDS := 1 2 3 4 5 6 8 9 10 12
TOP_RANDOM_COH := $(addprefix test-top-random-coh-,$(TOP_RANDOM_COH_SEEDS))

$(TOP_RANDOM_COH): test-top-random-coh-%:
	$(call run_test,top_random_coh_$*,sh -c "$(call top_sim,random_coh_$*,reduced,random_coh,$*,+RANDOM=$*)")

# Drawn scenarios with coherent averaging and the long-term reference on top, reduced build
TOP_RANDOM_COH_REF_SEEDS := 1 2 3 4
TOP_RANDOM_COH_REF := $(addprefix test-top-random-coh-ref-,$(TOP_RANDOM_COH_REF_SEEDS))

$(TOP_RANDOM_COH_REF): test-top-random-coh-ref-%:
	$(call run_test,top_random_coh_ref_$*,sh -c "$(call top_sim,random_coh_ref_$*,reduced,random_coh_reference,$*,+RANDOM=$*)")

# Drawn scenarios with covariance estimation and nulling on top, reduced build
TOP_RANDOM_COVAR_SEEDS := 1 2 4 5 13 24 39
TOP_RANDOM_COVAR := $(addprefix test-top-random-covar-,$(TOP_RANDOM_COVAR_SEEDS))

$(TOP_RANDOM_COVAR): test-top-random-covar-%:
	$(call run_test,top_random_covar_$*,sh -c "$(call top_sim,random_covar_$*,reduced,random_covar,$*,+RANDOM=$*)")

# Covariance estimation and nulling. Every run is also compared bit for bit with the model.
NULL_COMPARE := python3 dv/models/bw_null_compare.py

# Records, sets, counters and the corner cases, reduced build
TOP_COVAR_NAMES := exact commit-m m7 n1-swap mask invalid zero saturate hold-coh ring reset drop-1k
TOP_COVAR := $(addprefix test-top-covar-,$(TOP_COVAR_NAMES))

$(TOP_COVAR): test-top-covar-%:
	$(call run_test,top_covar_$(subst -,_,$*),sh -c "$(call top_sim,covar_$(subst -,_,$*),reduced,covar_$(subst -,_,$*),41)")
$(foreach name,$(TOP_COVAR_NAMES),$(eval $(call top_cov,covar_$(subst -,_,$(name)),reduced,covar_$(subst -,_,$(name)),41)))

# Bit-exact runs that need 16 elements or N = 4,096, full build
TOP_COVAR_FULL_NAMES := solve-1k n4-drain-1k latency-4k throughput-4k full-scale-1k
TOP_COVAR_FULL := $(addprefix test-top-covar-,$(TOP_COVAR_FULL_NAMES))

$(TOP_COVAR_FULL): test-top-covar-%:
	$(call run_test,top_covar_$(subst -,_,$*),sh -c "$(call top_sim,covar_$(subst -,_,$*),full,covar_$(subst -,_,$*),42)")

# Floor and path targets against the run without interferers, with the runs of nulling off measured
# $(call covar_runs,case,runs) simulates covar_<case>_<run> for every run, full build
covar_runs = $(foreach run,$(2),"$(call top_sim,covar_$(1)_$(run),full,covar_$(1)_$(run),43)")
covar_compare = $(NULL_COMPARE) $(call top_out,covar_$(1)_ref) $(call top_out,covar_$(1)_on) \
	$(foreach run,$(2),--measured $(run)=$(call top_out,covar_$(1)_$(run))) \
	--scenario $(TOP_DV_CASES)/covar_$(1)_on.scn --adapted-only --report $(call top_out,covar_$(1)_on)/figures.txt

TOP_COVAR_TARGETS := test-top-covar-null1-4k test-top-covar-null2-4k test-top-covar-n3-mainlobe \
	test-top-covar-quiet-4k test-top-covar-accuracy-4k test-top-covar-accuracy-l12-4k test-top-covar-accuracy-l15-4k

# Each target runs two to four full-build simulations at N = 4,096 in turn
$(TOP_COVAR_TARGETS): TEST_TIMEOUT = 3600

test-top-covar-null1-4k test-top-covar-null2-4k: test-top-covar-%-4k:
	$(call run_test,top_covar_$*_4k,$(TOP_STEPS) $(call covar_runs,$*,ref on off) "$(call covar_compare,$*,off)")

test-top-covar-n3-mainlobe:
	$(call run_test,top_covar_n3_mainlobe,$(TOP_STEPS) $(call covar_runs,n3,ref on) "$(call covar_compare,n3,)")

test-top-covar-quiet-4k:
	$(call run_test,top_covar_quiet_4k,$(TOP_STEPS) $(call covar_runs,quiet,ref on every off) \
		"$(call covar_compare,quiet,every off)")

test-top-covar-accuracy-4k:
	$(call run_test,top_covar_accuracy_4k,$(TOP_STEPS) "$(call top_sim,covar_accuracy_4k,full,covar_accuracy_4k,44)" \
		"$(FLOAT_CHAIN) $(call top_out,covar_accuracy_4k) --require-set --report $(call top_out,covar_accuracy_4k)/figures.txt")

# The same scenario at the heaviest loadings
test-top-covar-accuracy-l12-4k test-top-covar-accuracy-l15-4k: test-top-covar-accuracy-l%-4k:
	$(call run_test,top_covar_accuracy_l$*_4k,$(TOP_STEPS) \
		"$(call top_sim,covar_accuracy_l$*_4k,full,covar_accuracy_l$*_4k,44)" \
		"$(FLOAT_CHAIN) $(call top_out,covar_accuracy_l$*_4k) --require-set \
		--report $(call top_out,covar_accuracy_l$*_4k)/figures.txt")

SVDPI_INCLUDE ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

# The transaction model alone on a scenario, without the RTL, for writing scenarios. It prints the
# model's sets and notes and writes the float chain's data from the model's own snapshots.
top-model-run-%:
	@mkdir -p $(call top_out,model_$*)
	g++ -O2 -std=c++17 -Idv/models -I$(SVDPI_INCLUDE) -o $(call top_out,model_$*)/model_run dv/models/bw_dryrun.cpp \
		$(filter-out dv/models/bw_dryrun.cpp,$(TOP_DV_MODELS))
	$(call top_out,model_$*)/model_run $(TOP_DV_CASES)/$*.scn $(or $(BUILD_SIZE),reduced) $(call top_out,model_$*)

TOP_TESTS := $(TOP_SELFTESTS) $(TOP_MAIN) $(TOP_TARGETS) $(TOP_CORNERS) $(TOP_CORNERS_FULL) $(TOP_RANDOM) \
	$(TOP_COH) $(TOP_COH_FULL) $(TOP_COH_TARGETS) $(TOP_COH_WEAK_SEEDS) $(TOP_RANDOM_COH) $(TOP_RANDOM_COH_REF) $(TOP_RANDOM_COVAR) $(TOP_COVAR) $(TOP_COVAR_FULL) $(TOP_COVAR_TARGETS)
.PHONY: test-top $(TOP_TESTS) $(TOP_COH_WEAK_ALIASES)
test-top: $(TOP_TESTS)

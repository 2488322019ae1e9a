# Broadway-CS build and test

include tools/tools.mk

JOBS ?= $(shell nproc)
BUILD := build

# A sub-make joins the job queue of the make that started it, if that one
# runs in parallel, and takes $(JOBS) jobs of its own otherwise
SUB_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# Design and file lists
TOP := bw_top
TOP_LIST := rtl/bw_top.f
SVA_LIST := rtl/bw_top_sva.f
MACRO_LIST := rtl/macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))

# Shipped builds
BUILDS := full reduced
PARAMS_full := LANES=16 SLOTS=16 LOG2N_MAX=12
PARAMS_reduced := LANES=4 SLOTS=4 LOG2N_MAX=10

# ASAP7 libraries at the slow corner, macros last
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(patsubst rtl/common/macros/%.v,$(LIB_DIR)/%.lib,$(MACRO_MODELS))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SDC := syn/bw_top.sdc

.PHONY: all lint elab test synth clean
all: lint elab test

# Lint every shipped build
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)
lint:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(LINT_VERILATOR) $(LINT_SLANG) || status=$$?; \
	echo "lint: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: Verilator, $* build"
	verilator --lint-only -Wall lint/verilator.vlt $(wildcard rtl/*/lint_waivers.vlt) \
		-f $(TOP_LIST) -f $(MACRO_LIST) -f $(SVA_LIST) \
		--top-module $(TOP) $(addprefix -G,$(PARAMS_$*))

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang, $* build"
	slang -q -Weverything -Werror -f lint/slang.f \
		-f $(TOP_LIST) -f $(MACRO_LIST) -f $(SVA_LIST) \
		--top $(TOP) $(addprefix -G ,$(PARAMS_$*))

# Synthesis lint of every shipped build
ELAB_TARGETS := $(foreach build,$(BUILDS),elab-$(build))
.PHONY: $(ELAB_TARGETS)
elab:
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(ELAB_TARGETS) || status=$$?; \
	echo "elab: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

$(ELAB_TARGETS): elab-%:
	@echo "elab: synthesis lint, $* build"
	$(call ELAB_LINT,$(TOP),$(TOP_LIST),$(MACRO_MODELS),$(PARAMS_$*))

# Tests. Each dv/unit/<unit>/unit.mk adds its targets to UNIT_TESTS, and
# dv/top.mk defines test-top. Every test runs through run_test, which records
# its result and time for the summary. The command is one program with its
# arguments, run from the project root under a time limit, and
# $(TEST_DIR)/<name>/ is the test's own folder for the files that it writes.
TEST_DIR := $(BUILD)/test
TEST_TIMEOUT ?= 900
UNIT_TESTS :=

# $(call job_cpu,file) writes the processor seconds that the commands of the
# recipe's shell have used so far, from the shell's times
job_cpu = times > $(1).times; \
	awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); total += part[1] * 60 + part[2] } \
	printf "%d\n", total + 0.5 }' $(1).times > $(1); \
	rm -f $(1).times

# The simulator builds the C and C++ models of a test once into this folder,
# and every test and mutant tree with the same models loads that build
export SIM_LIB_DIR ?= $(CURDIR)/$(BUILD)/sim-models

# $(call run_test,name,command)
run_test = $(if $(call cov_shared,$(1),$(2)),$(call run_test_from_coverage,$(1)),$(call run_test_simulator,$(1),$(2)))

define run_test_simulator
	@mkdir -p $(TEST_DIR)/$(1)
	@echo "test: $(1) started"
	@start=$$(date +%s); \
	timeout $(TEST_TIMEOUT) $(2) > $(TEST_DIR)/$(1).log 2>&1; \
	status=$$?; \
	took=$$(( $$(date +%s) - start )); \
	echo $$took > $(TEST_DIR)/$(1).time; \
	$(call job_cpu,$(TEST_DIR)/$(1).cpu); \
	if [ $$status -eq 0 ]; then \
	  echo pass > $(TEST_DIR)/$(1).result; \
	  echo "test: $(1) passed in $$took s"; \
	else \
	  echo fail > $(TEST_DIR)/$(1).result; \
	  if [ $$status -eq 124 ]; then echo "timed out" >> $(TEST_DIR)/$(1).log; fi; \
	  echo "test: $(1) FAILED (status $$status) in $$took s, log in $(TEST_DIR)/$(1).log"; \
	fi
endef

# A unit test whose own run is also a coverage run takes the result of that
# run, which the test's target waits for (see COV_SHARE_RUNS below)
define run_test_from_coverage
	@mkdir -p $(TEST_DIR)
	@result=$$(cat $(COV_DIR)/$(1).result 2> /dev/null); \
	took=$$(cat $(COV_DIR)/$(1).time 2> /dev/null); \
	cp $(COV_DIR)/$(1)/run.log $(TEST_DIR)/$(1).log 2> /dev/null; \
	if [ "$$result" = pass ]; then \
	  echo pass > $(TEST_DIR)/$(1).result; \
	  echo "test: $(1) passed in its coverage run in $$took s"; \
	else \
	  echo fail > $(TEST_DIR)/$(1).result; \
	  echo "test: $(1) FAILED in its coverage run: $${result:-no result}"; \
	fi
endef

-include dv/unit/*/unit.mk
-include dv/top.mk

.PHONY: test-jobs
test-jobs: $(UNIT_TESTS) test-top

test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call longest_first,$(TEST_LEAVES)) test-jobs || status=$$?; \
	scripts/test_summary.sh $(TEST_DIR) dv/known_failures.txt $$status; status=$$?; \
	$(call costliest_jobs,test,$(TEST_DIR)); \
	$(call job_cpu,$(BUILD)/test.cpu); \
	echo "test: took $$(( $$(date +%s) - start )) s and $$(cat $(BUILD)/test.cpu) s of processor time"; \
	exit $$status

# Synthesis, by default of the full design. A unit alone takes
# SYNTH_TOP=<module> SYNTH_PARAMS="<name>=<value> ..." SYNTH_RESET=rst.
SYNTH_TOP ?= $(TOP)
SYNTH_PARAMS ?= $(PARAMS_full)
SYNTH_RESET ?= rst_n
SYNTH_DIR ?= $(BUILD)/synth$(if $(filter-out $(TOP),$(SYNTH_TOP)),-$(SYNTH_TOP))

synth:
	@test -d $(LIB_DIR) || { echo "synth: no ASAP7 libraries in $(LIB_DIR)"; exit 1; }
	@echo "synth: $(SYNTH_TOP), $(SYNTH_PARAMS)"
	$(call SYNTH,$(SYNTH_TOP),$(TOP_LIST),$(SDC),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(SYNTH_DIR),$(SYNTH_PARAMS),$(SYNTH_RESET))
	@cat $(SYNTH_DIR)/summary.txt

# Layout
#
# Each run synthesizes one top, lays it out with the stock flow from
# syn/config.mk and syn/bw_top.sdc, proves the routed netlist equal to the
# RTL, and prints the figures of the flow's reports. A run's files are in
# $(PNR_DIR)/<run>/, and pnr-report-<run> prints them again.
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_RUNS := framer reduced ifft cov engine
PNR_TOP_framer := bw_framer
PNR_PARAMS_framer := $(PARAMS_reduced)
PNR_RESET_framer := rst
PNR_UTILIZATION_framer := 15
PNR_TOP_reduced := $(TOP)
PNR_PARAMS_reduced := $(PARAMS_reduced)
PNR_RESET_reduced := rst_n
PNR_UTILIZATION_reduced := 40

# A run may set PNR_HOLD_MARGIN_<run> in ps for its hold repair, which
# overrides the margin that syn/config.mk gives the reduced build

# The covariance unit of the reduced build, and one subband engine of the
# solver, whose eight copies hold most of the solver's cells in either build
PNR_TOP_cov := bw_cov
PNR_PARAMS_cov := LANES=4 LOG2N_MAX=10
PNR_RESET_cov := rst
PNR_UTILIZATION_cov := 40
PNR_TOP_engine := bw_null_engine
PNR_PARAMS_engine := MACS=4
PNR_RESET_engine := rst
PNR_UTILIZATION_engine := 45

# The reduced build stops at LOG2N_MAX=10, so its delay lines never reach the
# banked RAMs of the full transforms. Two inverse lanes at LOG2N_MAX=12 are
# the smallest transform whose longest line is four banks of the 256 x 256
# macro, as in the full build. The macros take about three quarters of its
# area.
PNR_TOP_ifft := bw_ifft
PNR_PARAMS_ifft := SLOTS=2 LOG2N_MAX=12
PNR_RESET_ifft := rst
PNR_UTILIZATION_ifft := 50

# The full forward transform runs only on its own target, outside make pnr,
# because it takes about 40 minutes
PNR_MORE_RUNS := fft
PNR_TOP_fft := bw_fft
PNR_PARAMS_fft := LANES=16 LOG2N_MAX=12
PNR_RESET_fft := rst
PNR_UTILIZATION_fft := 40
PNR_ALL_RUNS := $(PNR_RUNS) $(PNR_MORE_RUNS)

$(addprefix pnr-,$(PNR_ALL_RUNS)): JOBS = $(PNR_CORES)

pnr_results = $(CURDIR)/$(PNR_DIR)/$(1)/results/asap7/broadway/$(1)

.PHONY: pnr $(addprefix pnr-,$(PNR_ALL_RUNS)) $(addprefix pnr-report-,$(PNR_ALL_RUNS))
pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-$$run || status=1; \
	done; \
	python3 scripts/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS)) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_ALL_RUNS)): pnr-%:
	@test -d $(LIB_DIR) || { echo "pnr: no ASAP7 libraries in $(LIB_DIR)"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$* $(call pnr_results,$*)
	@date +%s > $(PNR_DIR)/$*/start.txt
	@echo "pnr: $* synthesis of $(PNR_TOP_$*), $(PNR_PARAMS_$*)"
	@$(call SYNTH,$(PNR_TOP_$*),$(TOP_LIST),$(SDC),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(PNR_DIR)/$*/synth,$(PNR_PARAMS_$*),$(PNR_RESET_$*),$(PNR_DIR)/$*/stages) \
	  > $(PNR_DIR)/$*/synth.log 2>&1 || { echo "pnr: $* synthesis FAILED, log in $(PNR_DIR)/$*/synth.log"; exit 1; }
	@cp $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@echo "pnr: $* layout, log in $(PNR_DIR)/$*/flow.log"
	@$(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  DESIGN_NAME=$(PNR_TOP_$*) FLOW_VARIANT=$* NUM_CORES=$(PNR_CORES) CORE_UTILIZATION=$(PNR_UTILIZATION_$*) \
	  $(if $(PNR_HOLD_MARGIN_$*),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$*)) \
	  SYNTH_NETLIST_FILES=$(call pnr_results,$*)/1_2_yosys.v \
	  -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1; \
	echo "layout exit $$?" > $(PNR_DIR)/$*/status.txt
	@echo "pnr: $* equivalence of the routed netlist, log in $(PNR_DIR)/$*/equiv.log"
	@$(call EQUIV,$(PNR_TOP_$*),$(TOP_LIST),$(PNR_PARAMS_$*),$(call pnr_results,$*)/6_final.v,$(PNR_DIR)/$*/stages,$(SYNTH_LIBS),$(PNR_DIR)/$*/equiv) \
	  > $(PNR_DIR)/$*/equiv.log 2>&1; \
	echo "equivalence exit $$?" >> $(PNR_DIR)/$*/status.txt
	@date +%s > $(PNR_DIR)/$*/end.txt
	@python3 scripts/pnr_report.py $(PNR_DIR)/$*

$(addprefix pnr-report-,$(PNR_ALL_RUNS)): pnr-report-%:
	@python3 scripts/pnr_report.py $(PNR_DIR)/$*

# Gate-level tests of the reduced build's synthesized netlist, from unknown
# state with the ASAP7 cell models. pnr-gate-smoke runs the top-level smoke
# test on it, and pnr-gate-reset checks that every control output is known
# once reset ends. The netlist is synthesized again unless pnr-reduced left
# one. The testbench sets the build's parameters, which a netlist lacks, so
# a copy of the netlist declares them with their synthesized values.
GATE_DIR := $(BUILD)/gate
GATE_NETLIST := $(PNR_DIR)/reduced/synth/$(TOP).v
GATE_SOURCES = $(GATE_DIR)/$(TOP).v $(GATE_CELL_MODELS) $(MACRO_MODELS) $(GATE_SIM_OPTIONS)

.PHONY: pnr-gate pnr-gate-smoke pnr-gate-reset
pnr-gate: pnr-gate-smoke pnr-gate-reset

$(GATE_NETLIST):
	@echo "gate: synthesis of the reduced build"
	$(call SYNTH,$(TOP),$(TOP_LIST),$(SDC),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(PNR_DIR)/reduced/synth,$(PARAMS_reduced),rst_n)

$(GATE_DIR)/$(TOP).v: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	sed '1,/^module $(TOP)(/s/^module $(TOP)(/module $(TOP) #(parameter LANES = 4, parameter SLOTS = 4, parameter LOG2N_MAX = 10) (/' \
	  $< > $@
	@grep -q '^module $(TOP) #(parameter' $@ || { echo "gate: no module $(TOP) in $<"; rm -f $@; exit 1; }

pnr-gate-smoke: $(GATE_DIR)/$(TOP).v
	@mkdir -p $(TEST_DIR)
	$(call run_test,gate_smoke,sh -c "mkdir -p $(call top_out,gate_smoke) && $(SIM_RUN) $(GATE_SOURCES) \
		$(TOP_DV_TB) $(TOP_DV_MODELS) -Idv/models --top bw_tb $(TOP_PARAMS_reduced) --seed 1 \
		$(call top_plusargs,gate_smoke,smoke)")
	@test "$$(cat $(TEST_DIR)/gate_smoke.result)" = pass

pnr-gate-reset: $(GATE_DIR)/$(TOP).v
	@mkdir -p $(TEST_DIR)
	$(call run_test,gate_reset,$(SIM_RUN) $(GATE_SOURCES) dv/gate/bw_gate_reset_tb.sv --top bw_gate_reset_tb --seed 1)
	@test "$$(cat $(TEST_DIR)/gate_reset.result)" = pass

clean:
	rm -rf $(BUILD)

# Coverage
#
# Verilator builds every testbench again with line, branch and user coverage
# and runs it from a random initial state. Each dv/unit/<unit>/unit.mk,
# dv/top.mk and dv/cover.mk list their tests for this next to the simulator's
# targets:
#
#   COV_TESTS += <name>
#   COV_SOURCES_<name> := <-f lists, -I folders, sources, C and C++ models,
#                          --top and -G settings>
#   COV_PLUSARGS_<name> := <plusargs of the run>      (if any)
#   COV_SEED_<name> := <seed>                          (1 if unset)
#
# The sources are the words that SIM_RUN takes for that test, less its seed,
# random-start options and plusargs. Verilator gets -G name=value as
# -Gname=value and -I folder as -Ifolder. The test runs from the project
# root. Tests with the same sources share one build, which is a target of its
# own, so builds run in parallel and each run starts once its build is done.
# The top-level tests come first, because their builds and runs take longest.
# The design's C++ is compiled without optimization unless a test asks for
# more, because the compiler's time dominates at Verilator's own levels: the
# reduced top-level build took 1,005 s with them and 70 s without. The runtime
# and the C and C++ models are optimized in every build
# (scripts/coverage/build.mk). COV_LEVEL_<name> := -O1 compiles the design of
# a test's build at that level, and COV_OPTIMIZE_<name> := 1 keeps Verilator's
# own levels for the whole build, for tests whose runs are long. COV_DROPPED
# (dv/cover.mk) names runs that reached no line, branch or cover point that the
# others miss.
#
# A test that does not build or fails under Verilator fails the target, and
# so does a test without a result, a design file that no test reaches, a line
# or branch total under the goal, a cover point of a checker that no build
# contains, and a cover point that is never hit. dv/coverage/exclusions holds
# the exclusions, each with its reason.
-include dv/cover.mk

COV_DIR := $(BUILD)/coverage
COV_GOAL ?= 90
COV_TIMEOUT ?= 1200
COV_BUILD_JOBS ?= 4
COV_TESTS ?=
COV_DROPPED ?=
COV_TESTS := $(filter-out $(COV_DROPPED),$(COV_TESTS))
COV_ORDERED := $(filter top_%,$(COV_TESTS)) $(filter-out top_%,$(COV_TESTS))
COV_RUNS := $(addprefix coverage-run-,$(COV_ORDERED))
COV_CHECKERS := $(wildcard rtl/*/*_checker.sv) dv/tb/bw_tb_port_checker.sv
COV_VERILATOR = verilator --binary --timing --assert \
	--coverage-line --coverage-user --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	--build-jobs $(COV_BUILD_JOBS) -CFLAGS -I$(CURDIR)/dv/models

# Every build compiles the same runtime of the simulator, about 27 s of
# processor time. Where ccache is installed, the builds share one compile of
# it through a cache inside the coverage folder, which starts empty with the
# folder.
COV_CCACHE := $(shell command -v ccache 2> /dev/null)
COV_CACHE_ENV = $(if $(COV_CCACHE),CCACHE_DIR=$(CURDIR)/$(COV_DIR)/ccache)
COV_CACHE_OPTIONS = $(if $(COV_CCACHE),-MAKEFLAGS OBJCACHE=ccache)

# Clear the folder, run every build and run, then merge and report
define coverage_prepare
	rm -rf $(COV_DIR); \
	mkdir -p $(COV_DIR); \
	echo "coverage: $(words $(COV_TESTS)) runs"; \
	if [ -z "$(strip $(COV_TESTS))" ]; then \
	  echo "coverage: no test lists COV_TESTS"; \
	  exit 1; \
	fi
endef
define coverage_report
	scripts/coverage/merge.sh $(COV_DIR) || status=1; \
	python3 scripts/coverage/report.py --dir $(COV_DIR) --design $(TOP_LIST) \
	  --exclusions dv/coverage/exclusions --goal $(COV_GOAL) \
	  --tests "$(COV_TESTS)" --checkers "$(COV_CHECKERS)" --known dv/known_failures.txt || status=1; \
	$(call job_time,coverage,$(COV_DIR))
endef

.PHONY: coverage $(COV_RUNS)
coverage:
	@start=$$(date +%s); status=0; \
	$(coverage_prepare); \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call longest_first,$(COV_RUNS)) || status=$$?; \
	$(coverage_report); \
	echo "coverage: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Sources of one test for Verilator, with its C and C++ models by full path
cov_sources = $(foreach word,$(subst -I ,-I,$(subst -G ,-G,$(strip $(COV_SOURCES_$(1))))),$(if $(filter %.c %.cc %.cpp,$(word)),$(CURDIR)/$(word),$(word)))

# One build for every set of sources, named by a hash of them. The hashes are
# only worked out when a coverage target runs.
ifneq ($(filter ci coverage coverage-%,$(MAKECMDGOALS))$(COV_SHARE_RUNS),)
$(foreach test,$(COV_TESTS),$(eval COV_KEY_$(test) := $(shell echo '$(call cov_sources,$(test))' | md5sum | cut -c1-12)))
COV_KEYS := $(sort $(foreach test,$(COV_TESTS),$(COV_KEY_$(test))))
$(foreach test,$(COV_ORDERED),$(if $(COV_FIRST_$(COV_KEY_$(test))),,$(eval COV_FIRST_$(COV_KEY_$(test)) := $(test))))
endif

# Build once, and leave a .failed mark instead of failing, so that every test
# of the build reports it
$(COV_DIR)/build-%.done:
	@mkdir -p $(COV_DIR)
	@test=$(COV_FIRST_$*); \
	echo "coverage: building $* for $$test and the tests that share its sources"; \
	start=$$(date +%s); \
	$(COV_CACHE_ENV) timeout $(COV_TIMEOUT) $(COV_VERILATOR) $(call cov_sources,$(COV_FIRST_$*)) \
	  $(if $(COV_OPTIMIZE_$(COV_FIRST_$*)),,-MAKEFLAGS "-f $(CURDIR)/scripts/coverage/build.mk DESIGN_LEVEL=$(or $(COV_LEVEL_$(COV_FIRST_$*)),-O0)") $(COV_CACHE_OPTIONS) \
	  --Mdir $(COV_DIR)/build-$* -o sim > $(COV_DIR)/build-$*.log 2>&1 || touch $(COV_DIR)/build-$*.failed; \
	took=$$(( $$(date +%s) - start )); \
	echo $$took > $(COV_DIR)/build-$*.time; \
	$(call job_cpu,$(COV_DIR)/build-$*.cpu); \
	echo "coverage: build $* took $$took s"; \
	touch $@

# Run one test on its build
.SECONDEXPANSION:
$(COV_RUNS): coverage-run-%: $$(COV_DIR)/build-$$(COV_KEY_$$*).done
	@mkdir -p $(COV_DIR)/$*
	@obj=$(COV_DIR)/build-$(COV_KEY_$*); \
	if [ ! -x $$obj/sim ]; then \
	  echo "does not build under Verilator, log in $$obj.log" > $(COV_DIR)/$*.result; \
	  echo "coverage: $* does not build under Verilator, log in $$obj.log"; \
	else \
	  echo "coverage: $* running"; \
	  start=$$(date +%s); \
	  timeout $(COV_TIMEOUT) $$obj/sim +verilator+seed+$(or $(COV_SEED_$*),1) \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DIR)/$*/coverage.dat \
	    $(COV_PLUSARGS_$*) > $(COV_DIR)/$*/run.log 2>&1; \
	  status=$$?; \
	  took=$$(( $$(date +%s) - start )); \
	  echo $$took > $(COV_DIR)/$*.time; \
	  $(call job_cpu,$(COV_DIR)/$*.cpu); \
	  if [ $$status -eq 0 ] && [ -s $(COV_DIR)/$*/coverage.dat ]; then \
	    echo pass > $(COV_DIR)/$*.result; \
	    echo "coverage: $* passed in $$took s"; \
	  else \
	    echo "fails under Verilator (status $$status), log in $(COV_DIR)/$*/run.log" > $(COV_DIR)/$*.result; \
	    echo "coverage: $* FAILED under Verilator (status $$status) in $$took s, log in $(COV_DIR)/$*/run.log"; \
	  fi; \
	fi

# Formal proofs
#
# Each dv/formal/<name>/formal.mk adds its proofs to FORMAL_TARGETS, one entry
# for each task, as <sby file>:<task> from the project root (for example
# dv/formal/pdap/pdap.sby:prove), or as <sby file> for a file without tasks.
# SymbiYosys runs in the folder of the .sby file, so that its [files] are
# relative to it. Only a pass counts. A failed, undecided, erroring or
# timed-out proof fails the target, and a bounded proof reports its depth.
FORMAL_DIR := $(BUILD)/formal
# The coherent bank's value check to 32 steps takes about 25 to 40 minutes
# with the other jobs of the test command beside it, so the limit is an hour
FORMAL_TIMEOUT ?= 3600
FORMAL_TARGETS ?=
-include dv/formal/*/formal.mk

formal_file = $(word 1,$(subst :, ,$(1)))
formal_task = $(word 2,$(subst :, ,$(1)))
formal_folder = $(notdir $(patsubst %/,%,$(dir $(call formal_file,$(1)))))
formal_base = $(basename $(notdir $(call formal_file,$(1))))
formal_name = $(call formal_folder,$(1))$(if $(filter-out $(call formal_folder,$(1)),$(call formal_base,$(1))),_$(call formal_base,$(1)))$(if $(call formal_task,$(1)),_$(call formal_task,$(1)))
FORMAL_RUNS := $(foreach entry,$(FORMAL_TARGETS),formal-run-$(call formal_name,$(entry)))

# $(call formal_rule,entry)
define formal_rule
.PHONY: formal-run-$(call formal_name,$(1))
formal-run-$(call formal_name,$(1)):
	@echo "formal: $(call formal_name,$(1)) started"
	@start=$$$$(date +%s); \
	name=$(call formal_name,$(1)); \
	file=$(call formal_file,$(1)); \
	task=$(call formal_task,$(1)); \
	if [ ! -f $$$$file ]; then \
	  echo fail > $(FORMAL_DIR)/$$$$name.result; \
	  echo "formal: $$$$name FAILED, no file $$$$file"; \
	  exit 0; \
	fi; \
	(cd $$$$(dirname $$$$file) && timeout $(FORMAL_TIMEOUT) sby -f \
	  -d $(CURDIR)/$(FORMAL_DIR)/$$$$name $$$$(basename $$$$file) $$$$task) \
	  > $(FORMAL_DIR)/$$$$name.log 2>&1; \
	status=$$$$?; \
	took=$$$$(( $$$$(date +%s) - start )); \
	echo $$$$took > $(FORMAL_DIR)/$$$$name.time; \
	$$(call job_cpu,$(FORMAL_DIR)/$$$$name.cpu); \
	mode=$$$$(sed -n -E "s/^($$$${task:-none}:)? *mode +([a-z]+).*/\2/p" $$$$file | tail -1); \
	depth=$$$$(sed -n -E "s/^($$$${task:-none}:)? *depth +([0-9]+).*/\2/p" $$$$file | tail -1); \
	case $$$$mode in \
	  prove) kind="unbounded proof" ;; \
	  bmc|cover) kind="bounded $$$$mode, depth $$$${depth:-20}" ;; \
	  *) kind="mode $$$${mode:-unknown}" ;; \
	esac; \
	if [ $$$$status -eq 0 ] && grep -q "DONE (PASS" $(FORMAL_DIR)/$$$$name.log; then \
	  echo pass > $(FORMAL_DIR)/$$$$name.result; \
	  echo "formal: $$$$name passed ($$$$kind) in $$$$took s"; \
	else \
	  echo fail > $(FORMAL_DIR)/$$$$name.result; \
	  if [ $$$$status -eq 124 ]; then verdict="timed out after $(FORMAL_TIMEOUT) s"; \
	  else verdict=$$$$(grep -o "DONE ([A-Z]*" $(FORMAL_DIR)/$$$$name.log | tail -1 | cut -c7-); fi; \
	  echo "formal: $$$$name FAILED ($$$$kind, $$$${verdict:-no verdict}, status $$$$status) in $$$$took s, log in $(FORMAL_DIR)/$$$$name.log"; \
	fi
endef
$(foreach entry,$(FORMAL_TARGETS),$(eval $(call formal_rule,$(entry))))

define formal_prepare
	rm -rf $(FORMAL_DIR); \
	mkdir -p $(FORMAL_DIR); \
	if [ -z "$(strip $(FORMAL_TARGETS))" ]; then \
	  echo "formal: no dv/formal/*/formal.mk lists a proof"; \
	  exit 1; \
	fi
endef

.PHONY: formal
formal:
	@start=$$(date +%s); status=0; \
	$(formal_prepare); \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call longest_first,$(FORMAL_RUNS)) || status=$$?; \
	scripts/test_summary.sh $(FORMAL_DIR) dv/known_failures.txt $$status; status=$$?; \
	echo "formal: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Mutants
#
# dv/mutants/mutants.tsv holds deliberate test bugs: one-line faults that
# scripts/mutants/draw.py drew across the units' RTL, each with the test that
# catches it. For every unit listed in dv/mutants/active_units.txt, each
# catching test first runs on an unchanged copy of the tree, and then each
# mutant is applied to its own copy in $(BUILD)/mutants/<id>/ and its catching
# test runs there, one make job per test and per mutant. A mutant is killed
# only when that test fails on its own checks or cycle watchdog. A survivor
# listed in dv/mutants/proved.txt counts as proved only when its eqy proof,
# one more make job under the same time limit, passes. Any other survivor
# fails the target unless dv/mutants/waivers.txt gives its reason (two at
# most), and so does a mutant that does not build, times out or whose line is
# gone, and a listed proof that fails, times out or can't run.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 600
MUTANT_OPTIONS = --table dv/mutants/mutants.tsv --active dv/mutants/active_units.txt \
	--waivers dv/mutants/waivers.txt --proved dv/mutants/proved.txt \
	--dir $(MUTANT_DIR) --timeout $(MUTANT_TIMEOUT)

# Rows as <id>=<catching test> and the proved rows, read only when a mutant
# target runs
ifneq ($(filter ci mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell scripts/mutants/run.sh list $(MUTANT_OPTIONS))
MUTANT_PROVED := $(shell scripts/mutants/run.sh proofs $(MUTANT_OPTIONS))
endif
mutant_id = $(word 1,$(subst =, ,$(1)))
mutant_test = $(word 2,$(subst =, ,$(1)))
MUTANT_RUNS := $(foreach row,$(MUTANT_ROWS),mutant-run-$(call mutant_id,$(row)))
MUTANT_PROOFS := $(addprefix mutant-prove-,$(MUTANT_PROVED))
MUTANT_BASELINES := $(sort $(foreach row,$(MUTANT_ROWS),mutant-baseline-$(call mutant_test,$(row))))
$(foreach row,$(MUTANT_ROWS),$(eval mutant-run-$(call mutant_id,$(row)): mutant-baseline-$(call mutant_test,$(row))))

define mutants_prepare
	rm -rf $(MUTANT_DIR); \
	mkdir -p $(MUTANT_DIR); \
	scripts/mutants/run.sh check $(MUTANT_OPTIONS) || exit 1
endef
mutants_report = scripts/mutants/run.sh summary $(MUTANT_OPTIONS) || status=1; \
	$(call job_time,mutants,$(MUTANT_DIR))

.PHONY: mutants $(MUTANT_RUNS) $(MUTANT_BASELINES) $(MUTANT_PROOFS)
mutants:
	@start=$$(date +%s); status=0; \
	$(mutants_prepare); \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) $(call longest_first,$(MUTANT_PROOFS) $(MUTANT_RUNS)) || status=$$?; \
	$(mutants_report); \
	echo "mutants: took $$(( $$(date +%s) - start )) s"; \
	exit $$status

$(MUTANT_BASELINES): mutant-baseline-%:
	@MAKE="$(MAKE)" scripts/mutants/run.sh baseline $(MUTANT_OPTIONS) $*; \
	status=$$?; \
	$(call job_cpu,$(MUTANT_DIR)/baseline-$*.cpu); \
	exit $$status

$(MUTANT_RUNS): mutant-run-%:
	@MAKE="$(MAKE)" SIM_CHECK="$(SIM_CHECK)" scripts/mutants/run.sh mutant $(MUTANT_OPTIONS) $*; \
	status=$$?; \
	$(call job_cpu,$(MUTANT_DIR)/$*.cpu); \
	exit $$status

$(MUTANT_PROOFS): mutant-prove-%:
	@scripts/mutants/run.sh prove $(MUTANT_OPTIONS) $*; \
	status=$$?; \
	$(call job_cpu,$(MUTANT_DIR)/$*.prove.cpu); \
	exit $$status

# $(call job_time,check,folder) adds up the seconds of the jobs' .time files,
# and the processor seconds of their .cpu files
job_time = cat $(2)/*.time 2> /dev/null | awk '{ total += $$1 } \
	END { printf "$(1): %d s of job time in %d jobs\n", total, NR }'; \
	$(call cpu_time,$(1),$(2))
cpu_seconds = cat $(1)/*.cpu 2> /dev/null | awk '{ total += $$1 } END { printf "%d\n", total }'
cpu_time = echo "$(1): $$($(call cpu_seconds,$(2))) s of processor time"

# $(call costliest_jobs,check,folders) names the ten jobs that took the most
# processor time
costliest_jobs = echo "$(1): the ten costliest jobs in processor time"; \
	for file in $(addsuffix /*.cpu,$(2)); do \
	  if [ -e $$file ]; then echo "$$(cat $$file) $$file"; fi; \
	done | sort -rn | head -10 | \
	awk '{ name = $$2; sub(/^$(BUILD)\//, "", name); sub(/\.cpu$$/, "", name); printf "$(1): %7d s  %s\n", $$1, name }'

# Every check in one job queue
#
# make ci runs lint, elab, test, formal, mutants and coverage as one sub-make,
# so that the jobs of all six share the $(JOBS) jobs, and a job that is known
# to take long starts first. CI_FIRST lists those jobs, longest first, as
# patterns. Each check then reports as it does alone, and a job that stopped
# with an error fails the run too.
CI_FIRST := formal-run-%_prove mutant-prove-% test-ifft-full test-fft-full coverage-run-ifft_sizes coverage-run-fft_sizes \
	coverage-run-coherent_random test-coherent-full-% \
	test-top-accuracy-4k test-top-coh-accuracy-4k test-top-coh-lock-% test-top-coh-latency-4k \
	test-top-throughput-4k test-top-coh-throughput_4k test-top-exact-full-4k test-top-drain-4k \
	test-top-coh-exact_full test-top-coh-c%_commit_k test-top-coh-c3_epoch_drain test-top-exact-full-% \
	test-top-drain-% test-top-random-full-% test-top-corner-window_2k formal-run-% test-ifft-sizes \
	test-fft-sizes coverage-run-top_% test-ingress-full
longest_first = $(foreach pattern,$(CI_FIRST),$(filter $(pattern),$(1))) \
	$(filter-out $(CI_FIRST),$(1))
TEST_LEAVES = $(sort $(foreach variable,$(filter %_TESTS,$(.VARIABLES)),$(filter test-%,$($(variable)))))

# Tests that run once
#
# make ci sets COV_SHARE_RUNS=1 for its jobs. A unit test whose command is
# then exactly its coverage run is not run in the simulator again: its target
# waits for the coverage run and takes that run's result. Exactly means the
# same simulator words, sources, parameters, plusargs and seed, apart from the
# simulator's random start, and for a top-level test also apart from the
# folder that it writes (made with mkdir inside sh -c). A top-level test runs
# once only where COV_SHARED_TOP (dv/cover.mk) names it, and no test that
# COV_FOUR_STATE names runs once. Every other test runs
# in the simulator as before. The variable counts only on the command line,
# so that the make of a mutant's tree, which gets the environment, runs its
# tests in the simulator.
ifneq ($(origin COV_SHARE_RUNS),command line)
COV_SHARE_RUNS :=
endif

# $(call same_words,words,words) is not empty when both hold the same words
same_words = $(if $(strip $(filter-out $(1),$(2)) $(filter-out $(2),$(1))),,same)

# $(call cov_shared,name,command) is not empty when the test's run is shared.
# Each random start of the simulator in the command is taken out first, and
# so are the words that make the test's own folder.
empty :=
space := $(empty) $(empty)
quote := "
cov_expected = $(SIM_RUN) $(COV_SOURCES_$(1)) --seed $(or $(COV_SEED_$(1)),1) $(COV_PLUSARGS_$(1))
cov_without_starts = $(if $(1),$(call cov_without_starts,$(wordlist 2,$(words $(1)),$(1)),$(subst \
	$(space)$(strip $(call SIM_RANDOM_INIT,$(firstword $(1)),$(3)))$(space),$(space),$(space)$(2)$(space)),$(3)),$(2))
cov_command = $(subst $(TEST_DIR)/$(1),$(COV_DIR)/$(1),$(filter-out sh -c mkdir -p && $(TEST_DIR)/$(1),$(subst \
	$(quote),,$(2))))
cov_shared = $(if $(filter $(1),$(COV_SHARED_NAMES)),$(call same_words,$(call cov_expected,$(1)),$(call \
	cov_without_starts,$(call cov_command,$(1),$(2)),$(call cov_command,$(1),$(2)),$(or $(COV_SEED_$(1)),1))))

# Find each shared coverage run's test target, whose name differs from the
# run's only in dashes for underscores, and make the target wait for the run
ifneq ($(COV_SHARE_RUNS),)
$(foreach leaf,$(TEST_LEAVES),$(eval TEST_LEAF_$(subst -,_,$(patsubst test-%,%,$(leaf))) += $(leaf)))
COV_SHARED_NAMES := $(foreach test,$(filter-out $(COV_FOUR_STATE) $(filter-out $(COV_SHARED_TOP),$(filter top_%,$(COV_TESTS))),$(COV_TESTS)),$(if \
	$(filter 1,$(words $(TEST_LEAF_$(subst -,_,$(test))))),$(test)))
$(foreach test,$(COV_SHARED_NAMES),$(eval $(TEST_LEAF_$(subst -,_,$(test))): coverage-run-$(test)))
endif

.PHONY: ci
ci:
	@start=$$(date +%s); status=0; \
	$(coverage_prepare); \
	$(formal_prepare); \
	$(mutants_prepare); \
	rm -rf $(TEST_DIR); \
	mkdir -p $(TEST_DIR); \
	$(MAKE) --no-print-directory -k $(SUB_JOBS) COV_SHARE_RUNS=1 $(call longest_first,$(COV_RUNS) $(FORMAL_RUNS) \
	  $(MUTANT_PROOFS) $(MUTANT_RUNS) $(TEST_LEAVES) $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_TARGETS)) test-jobs; \
	make_status=$$?; \
	echo "ci: all jobs ended after $$(( $$(date +%s) - start )) s"; \
	echo "ci: test"; \
	scripts/test_summary.sh $(TEST_DIR) dv/known_failures.txt 0 || status=1; \
	echo "ci: formal"; \
	scripts/test_summary.sh $(FORMAL_DIR) dv/known_failures.txt 0 || status=1; \
	echo "ci: mutants"; \
	$(mutants_report); \
	echo "ci: coverage"; \
	$(coverage_report); \
	if [ $$make_status -ne 0 ]; then \
	  echo "ci: a job stopped with an error (make status $$make_status)"; \
	  status=1; \
	fi; \
	$(call job_cpu,$(BUILD)/ci.cpu); \
	total=$$(cat $(BUILD)/ci.cpu); \
	test=$$($(call cpu_seconds,$(TEST_DIR))); \
	coverage=$$($(call cpu_seconds,$(COV_DIR))); \
	formal=$$($(call cpu_seconds,$(FORMAL_DIR))); \
	mutants=$$($(call cpu_seconds,$(MUTANT_DIR))); \
	echo "ci: $$total s of processor time: test $$test s, coverage $$coverage s, formal $$formal s," \
	  "mutants $$mutants s, lint, elab and reports $$(( total - test - coverage - formal - mutants )) s"; \
	$(call costliest_jobs,ci,$(TEST_DIR) $(COV_DIR) $(FORMAL_DIR) $(MUTANT_DIR)); \
	echo "ci: took $$(( $$(date +%s) - start )) s and $$total s of processor time"; \
	exit $$status

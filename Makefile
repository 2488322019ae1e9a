# Broadway-CS build and test

include tools/tools.mk

JOBS ?= $(shell nproc)
BUILD := build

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
lint: $(LINT_VERILATOR) $(LINT_SLANG)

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
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@echo "elab: synthesis lint, $* build"
	$(call ELAB_LINT,$(TOP),$(TOP_LIST),$(MACRO_MODELS),$(PARAMS_$*))

# Tests. Each dv/unit/<unit>/unit.mk adds its targets to UNIT_TESTS, and
# dv/top.mk defines test-top. Every test runs through run_test, which records
# its result for the summary. The command is one program with its arguments,
# run from the project root under a time limit, and $(TEST_DIR)/<name>/ is
# the test's own folder for the files that it writes.
TEST_DIR := $(BUILD)/test
TEST_TIMEOUT ?= 900
UNIT_TESTS :=

# $(call run_test,name,command)
define run_test
	@mkdir -p $(TEST_DIR)/$(1)
	@echo "test: $(1) started"
	@timeout $(TEST_TIMEOUT) $(2) > $(TEST_DIR)/$(1).log 2>&1; \
	status=$$?; \
	if [ $$status -eq 0 ]; then \
	  echo pass > $(TEST_DIR)/$(1).result; \
	  echo "test: $(1) passed"; \
	else \
	  echo fail > $(TEST_DIR)/$(1).result; \
	  if [ $$status -eq 124 ]; then echo "timed out" >> $(TEST_DIR)/$(1).log; fi; \
	  echo "test: $(1) FAILED (status $$status), log in $(TEST_DIR)/$(1).log"; \
	fi
endef

-include dv/unit/*/unit.mk
-include dv/top.mk

test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_TESTS) test-top || status=$$?; \
	scripts/test_summary.sh $(TEST_DIR) dv/known_failures.txt $$status

# Synthesis of the full design
synth:
	@test -d $(LIB_DIR) || { echo "synth: no ASAP7 libraries in $(LIB_DIR)"; exit 1; }
	@echo "synth: $(TOP), full build"
	$(call SYNTH,$(TOP),$(TOP_LIST),$(SDC),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(BUILD)/synth,$(PARAMS_full),rst_n)
	@cat $(BUILD)/synth/summary.txt

clean:
	rm -rf $(BUILD)

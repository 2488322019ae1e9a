# Tool commands

# Simulator: compile and run one testbench. Takes -f lists, -I folders,
# sources, C and C++ models, --top, --seed and +plusargs, and exits nonzero
# on $error, $fatal or a failed assertion. sim_run.py builds the C and C++
# models once into a shared library in $(SIM_LIB_DIR), if that is set, and
# passes it with -sv_lib, so that the tests with the same models share one
# compile of them.
SIM_RUN = tools/sim_run.py --timescale 1ns/1ps

# Simulator: random initial state of every register and memory below one
# module, $(call SIM_RANDOM_INIT,module,seed)
SIM_RANDOM_INIT = --two-state=random:$(2) --two-state-module $(1)

# Synthesis lint of a whole design: refuses latches, combinational loops and
# undriven or multiply driven nets.
# $(call ELAB_LINT,top,file lists,macro models,parameters)
ELAB_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
	$(foreach model,$(3),--ours $(model)) \
	$(foreach param,$(4),-G $(param)) \
	$(foreach list,$(2),-f $(list))

# Synthesis of one top into a folder of netlist and reports (summary.txt,
# results.txt, estimate.txt, timing.txt, area.txt).
# A ninth argument names a folder for the inner stages that guide the
# equivalence check.
# $(call SYNTH,top,file list,constraints,liberty files,don't-use cells,folder,parameters,reset input[,stages])
SYNTH = gatesyn --no-guess tools/synth.tcl -top $(1) -list $(2) -sdc $(3) \
	-libs "$(4)" -dont_use "$(5)" -out $(6) -parameters "$(7)" -reset "$(8)" \
	-stages "$(9)" -threads $(JOBS)

# Simulator: read and elaborate one testbench without running it. Takes the
# same words as SIM_RUN and exits nonzero when the design does not build.
SIM_CHECK = tools/sim_run.py --timescale 1ns/1ps --lint-only

# Layout: the stock OpenROAD flow with the layout tool in its place. Takes
# the flow's variables and targets. The final report ends with the hook
# pnr_signoff.tcl, which writes 6_signoff.rpt with the wiring faults and the
# slacks per corner.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	OPENROAD_EXE=$(shell command -v laypnr) \
	POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_signoff.tcl

# Equivalence of a netlist with the RTL, macros compared at their pins.
# Only exit 0 is a proof.
# $(call EQUIV,top,file list,parameters,netlist,stages folder,liberty files,folder)
EQUIV = tools/equiv.sh $(1) $(2) "$(3)" $(4) "$(5)" "$(6)" $(7) $(JOBS)

# Simulator: a gate-level netlist with the ASAP7 cell models of the platform,
# read where they lie, without timing
GATE_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_SIM_OPTIONS = -nospecify

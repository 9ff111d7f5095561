# Team tool commands

SIMULATOR := poppy
SYNTHESIZER := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck

# Tools that CI needs on PATH
TEAM_TOOLS := $(SIMULATOR) $(SYNTHESIZER)

# Unit testbench, compiled and run at once, from a random two-state start, ended
# by its first error as under Verilator
# $(call SIM_RUN,file list,top,seed)
SIM_RUN = $(SIMULATOR) sim -F $(1) --top $(2) --seed $(3) --two-state=random:$(3) --stop-after-errors 1

# Elaboration of a unit testbench alone, the build step of a mutant's run
# $(call SIM_ELAB,file list,top)
SIM_ELAB = $(SIMULATOR) elab -F $(1) --top $(2)

# Harness build through the simulator, which takes Verilator's options
SIM_VERILATE = $(SIMULATOR) verilate

# Elaboration check that refuses latches, loops, undriven and multiply driven nets
# $(call ELAB_RUN,top,file list,black-box declarations,black-box modules)
ELAB_RUN = $(SYNTHESIZER) lint --top $(1) --rules chip --no-latches \
	--ours $(3) --empty-blackboxes $(addprefix --blackbox ,$(4)) -F $(2)

# Synthesis and its reports, driven by the SYNTH_* variables
SYNTH_RUN = tools/synth.sh

# Full-size synthesis builds for speed. A balanced build stops at the synthesizer's own
# estimate of the clock, which left the core clock 28 ps short in the timing report.
SYNTH_RUN_FULL = SYNTH_GOAL=speed tools/synth.sh

# Print the version of each team tool
define TOOL_VERSIONS
	@for tool in $(SIMULATOR) $(SYNTHESIZER) $(ROUTER) $(EQUIVALENCE); do \
	  printf '  %-10s %s\n' "$$tool" "$$($$tool --version 2>&1 | head -n 1)"; \
	done
endef

# Layout through OpenROAD-flow-scripts, run on the router
# $(call LAYOUT_RUN,work folder,design config,flow variables)
LAYOUT_RUN = (cd $(1) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(2) OPENROAD_EXE=$$(command -v $(ROUTER)) $(3) finish)

# Equivalence of a netlist with the RTL, driven by the EQUIV_* variables
EQUIV_RUN = tools/equiv.sh

# Equivalence of a module's RTL with an earlier version, driven by the RTL_EQ_* variables
EQUIV_RTL_RUN = tools/equiv_rtl.sh

# Four-state run of a netlist from unknown state, with timing paths and checks off
# $(call SIM_RUN_GATES,files,top,options)
SIM_RUN_GATES = $(SIMULATOR) sim --top $(2) -nospecify --timescale 1ns/1ps $(3) $(1)

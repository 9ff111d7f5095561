# Team tool commands

SIMULATOR := poppy
SYNTHESIZER := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck

# Tools that CI needs on PATH
TEAM_TOOLS := $(SIMULATOR) $(SYNTHESIZER)

# Unit testbench, compiled and run at once, from a random two-state start
# $(call SIM_RUN,file list,top,seed)
SIM_RUN = $(SIMULATOR) sim -F $(1) --top $(2) --seed $(3) --two-state=random:$(3)

# Harness build through the simulator, which takes Verilator's options
SIM_VERILATE = $(SIMULATOR) verilate

# Elaboration check that refuses latches, loops, undriven and multiply driven nets
# $(call ELAB_RUN,top,file list,black-box declarations,black-box modules)
ELAB_RUN = $(SYNTHESIZER) lint --top $(1) --rules chip --no-latches \
	--ours $(3) --empty-blackboxes $(addprefix --blackbox ,$(4)) -F $(2)

# Synthesis and its reports, driven by the SYNTH_* variables
SYNTH_RUN = tools/synth.sh

# Print the version of each team tool
define TOOL_VERSIONS
	@for tool in $(SIMULATOR) $(SYNTHESIZER) $(ROUTER) $(EQUIVALENCE); do \
	  printf '  %-10s %s\n' "$$tool" "$$($$tool --version 2>&1 | head -n 1)"; \
	done
endef

# Command lines of the simulator, the synthesis tool and the equivalence checker.
# The Makefile includes this file and uses only the variables below.

# Simulation, as templates that dv/run_tests.py fills in
SIM_DEFAULT := poppy
SIM_BUILD_poppy :=
SIM_RUN_poppy := poppy sim -f {filelist} --top {top} --seed {seed} --threads 1 {params} {plusargs}
SIM_PARAM_poppy := -G{name}={value}

# Lint read of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches $(addprefix --blackbox ,$(MACROS))

# Synthesis at the slow corner: $(call SYNTH_RUN,top,name=value parameters,file list,output folder)
FLOW_HOME ?= /opt/orfs/flow
SYNTH_RUN = FLOW_HOME=$(FLOW_HOME) gatesyn tools/synth.tcl $(1) $(3) $(4) $(JOBS) $(2) > $(4)/$(1).log 2>&1

# Equivalence
EQUIV_CMD = eqcheck

# Versions, for the record
TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

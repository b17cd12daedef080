# Command lines of the simulator, the synthesis tool and the equivalence checker.
# The Makefile includes this file and uses only the variables below.

# Simulation, as templates that dv/run_tests.py fills in
SIM_DEFAULT := poppy
SIM_BUILD_poppy :=
SIM_RUN_poppy := poppy sim -f {filelist} --top {top} --seed {seed} --threads 1 --cache {outdir}/sim_cache {params} {plusargs}
SIM_PARAM_poppy := -G{name}={value}

# Lint read of the whole design: latches, loops, undriven and multiply driven nets
ELAB_CMD = gatesyn lint --rules chip --no-latches $(addprefix --blackbox ,$(MACROS))

# Synthesis at the slow corner: $(call SYNTH_CMD,top,file list,output folder),
# with the SYNTH_PARAMS_, SYNTH_KEEP_, SYNTH_MODELS_ and SYNTH_GROUPS_ lists
# of that top from the Makefile. A model is the Liberty file that SYNTH_MODEL_CMD writes
# from a unit's netlist, reading the models of the units inside it:
# $(call SYNTH_MODEL_CMD,top,netlist,Liberty file,inner models).
# $(call SYNTH_SUMMARY,top) prints the table of a run and fails on a missing
# report, and SYNTH_OWNERS_ names the unit of each failing path by its end.
FLOW_HOME ?= /opt/orfs/flow
synth_words = $(foreach word,$(2),$(1) '$(word)')
SYNTH_CMD = env FLOW_HOME=$(FLOW_HOME) gatesyn tools/synth.tcl $(1) $(2) $(3) $(SYNTH_THREADS) \
  $(call synth_words,-param,$(SYNTH_PARAMS_$(1))) $(call synth_words,-keep,$(SYNTH_KEEP_$(1))) \
  $(foreach model,$(SYNTH_MODELS_$(1)),-model $(model)=$(3)/$(model).lib) \
  -unit '$(1)=*' $(call synth_words,-group,$(SYNTH_GROUPS_$(1)))
SYNTH_MODEL_CMD = env FLOW_HOME=$(FLOW_HOME) MODEL_TOP=$(1) MODEL_NETLIST=$(2) MODEL_LIB=$(3) \
  MODEL_INNER='$(foreach model,$(4),$(dir $(2))$(model).lib)' laypnr -exit tools/timing_model.tcl
SYNTH_SUMMARY = python3 tools/synth_summary.py --groups $(words $(SYNTH_GROUPS_$(1))) \
  $(call synth_words,--owner,$(SYNTH_OWNERS_$(1))) $(SYNTH_DIR) $(1)

# Equivalence
EQUIV_CMD = eqcheck

# Versions, for the record
TOOL_VERSIONS = poppy --version; gatesyn --version; eqcheck --version; laypnr -version

include tools/pnr.mk

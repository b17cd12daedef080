# Command lines of make pnr: synthesis for layout, the flow with laypnr as its
# OpenROAD, the report of a routed block, eqcheck of the routed netlist and the
# netlist test on poppy. The Makefile includes this file through tools.mk and
# uses only the variables below.

pnr_comma := ,
pnr_space := $(subst ,, )

PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS = $(foreach name,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(PNR_LIB_DIR)/asap7sc7p5t_$(name))
PNR_MACRO_LIBS = $(foreach macro,$(MACROS),$(PNR_LIB_DIR)/$(macro).lib)
PNR_SOURCES = $(addprefix -G ,$(2)) $(addprefix --blackbox ,$(MACROS)) -f $(abspath $(3)) \
  $(abspath $(MACRO_STUBS))

# Synthesis of one block at the slow corner:
# $(call PNR_SYNTH_TOP_CMD,top,parameters,file list,folder) writes FOLDER/TOP.v,
# and PNR_SYNTH_CMD also the stages that guide the equivalence check. With
# --run-record an SDC command that gatesyn cannot run (SDC-002, otherwise a
# warning that drops the line) ends the run with exit code 2.
PNR_SYNTH_TOP_CMD = gatesyn --run-record $(4)/$(1).run.json --top $(1) $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  $(addprefix --sdc ,$(PNR_SDC) $(PNR_SYNTH_SDC)) --same-polarity --threads $(PNR_THREADS) \
  -o $(4)/$(1).v $(PNR_SOURCES)
PNR_SYNTH_CMD = $(PNR_SYNTH_TOP_CMD) --stages $(4)/stages

# The flow to a routed and reported block: $(call PNR_FLOW_CMD,config.mk,work folder),
# with PNR_UNIT and PNR_NETLIST in the environment. The hook pnr_align.tcl
# keeps the source latency of the port clock at the clock's arrival at the
# registers from global placement on. laypnr keeps that setting in the .odb,
# so later steps and the report follow it too. The flow's variable for it,
# PNR_ALIGN_VIRTUAL_CLOCKS=1, did not reach the steps.
PNR_FLOW_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_THREADS) \
  PRE_GLOBAL_PLACE_SKIP_IO_TCL=$(abspath tools/pnr_align.tcl) finish

# Routed figures of a block at both corners, one laypnr run per corner
# (pnr_report.sh): $(call PNR_REPORT_CMD,results folder,reports folder,output)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(PNR_CELL_LIBS))
PNR_REPORT_CMD = env PNR_RESULTS=$(abspath $(1)) PNR_REPORTS=$(abspath $(2)) \
  PNR_WC_LIBS='$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)' PNR_BC_LIBS='$(PNR_BC_LIBS) $(PNR_MACRO_LIBS)' \
  tools/pnr_report.sh $(PNR_REPORT_TCL) $(abspath $(3))

# Equivalence of a routed netlist with its RTL. The checker refuses inputs in
# its working folder, so the job runs in FOLDER with its files in FOLDER/in:
# $(call PNR_REF_CMD,top,parameters,file list,FOLDER) writes the reference,
# $(call PNR_EQUIV_JOB,top,FOLDER) the job, with the stages of synthesis as hints, and
# $(call PNR_EQUIV_CMD,FOLDER) proves it.
PNR_REF_CMD = gatesyn ref --top $(1) -o $(abspath $(4))/in/ref.v $(PNR_SOURCES)
PNR_EQUIV_JOB = { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(foreach lib,$(PNR_CELL_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'equiv.log'"; \
  echo "budget_wall_s: $(PNR_EQUIV_SECONDS)"; \
  echo "budget_rss_gb: $(PNR_MAX_GB)"; \
  } > $(2)/job.yaml
PNR_EQUIV_CMD = cd $(1) && eqcheck --config job.yaml

# Netlist test on the ASAP7 cell models, from unknown state:
# $(call PNR_SIM_CMD,file list,top,seed,netlist and plusargs)
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_SIM_CMD = poppy sim -nospecify $(addprefix -v ,$(PNR_CELL_MODELS)) -f $(1) --top $(2) \
  --seed $(3) --threads 1 $(4)

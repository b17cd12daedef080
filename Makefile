# Sullana-XBAR build: lint, elaboration, tests, coverage, proofs, synthesis and layout

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
STEP_TIMEOUT ?= 3600
# A lint or elaboration of the whole design can take 4 GB, so these run at
# most one job per 4 GB available
MEM_JOBS := $(shell awk '/MemAvailable/ { n = int($$2 / 4194304); print (n < 1) ? 1 : n }' /proc/meminfo)
LINT_JOBS ?= $(shell j=$(JOBS); m=$(MEM_JOBS); echo $$(( j < m ? j : m )))
# Memory in GB that the tests of make test may hold at once, by the +mem_gb
# of their suite lines (0.5 GB where none is given). Empty takes what the
# machine has available at the start, less 1 GB.
MEM_GB ?=
T ?= *
SEED ?=
SIM ?=

RTL_F := rtl/sxb.f
SCHED_F := rtl/sxb_sched.f
RTL_FILES = $(shell grep -hv '^\s*[-+\#]' $(RTL_F) $(SCHED_F) | grep -v '^\s*$$')
MACRO_STUBS := syn/fakeram7_blackbox.v
MACROS := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28

include tools/tools.mk

comma := ,
space := $(subst ,, )

# Under a make -j that runs several steps at once (make ci), the steps share
# its jobserver, and a step's own -j would start a pool of its own
jobserver = $(findstring --jobserver-auth,$(MAKEFLAGS))
sub_jobs = $(if $(jobserver),,-j $(1))

# Builds that ship, as comma-separated top parameters ("default" for none).
# Every configuration a test runs must be listed here.
LINT_CONFIGS := \
  RADIX=4 \
  RADIX=4,ING_CELLS=16,EGR_CELLS=32,MAX_PKT_BYTES=2048 \
  RADIX=8 \
  RADIX=16 \
  RADIX=8,DATA_W=64,ING_CELLS=256,EGR_CELLS=512 \
  RADIX=8,DATA_W=256 \
  RADIX=8,CELL_BEATS=4,ITERATIONS=1,ING_CELLS=256,EGR_CELLS=512 \
  RADIX=8,CELL_BEATS=4,ITERATIONS=2,ING_CELLS=256,EGR_CELLS=512 \
  RADIX=8,CELL_BEATS=16,ITERATIONS=1 \
  RADIX=8,CELL_BEATS=16,ITERATIONS=2 \
  RADIX=8,CELL_BEATS=16,ITERATIONS=8 \
  RADIX=8,ITERATIONS=1 \
  RADIX=8,ITERATIONS=2 \
  RADIX=8,NUM_CLASSES=1 \
  RADIX=8,NUM_CLASSES=8 \
  RADIX=8,ING_CELLS=64,EGR_CELLS=128,MAX_PKT_BYTES=8192

# The tile array alone. Verilator runs out of 10 GB within three minutes on
# the array at RADIX 64 and would take hours at RADIX 128, so slang alone
# reads those two in make lint, and lint-full adds Verilator at RADIX 64.
XPT_CONFIGS := RADIX=16
XPT_SLANG_CONFIGS := default RADIX=128

# Every other module of the file lists is linted alone at its default
# parameters, and the whole default build (RADIX 64) by slang. Verilator
# needs about 20 GB for it, so it runs in lint-full only.
UNITS = $(filter-out sxb_top sxb_xpt,$(basename $(notdir $(RTL_FILES))))

# Whole-design elaboration: default and layout builds
ELAB_CONFIGS := default RADIX=8,ING_CELLS=64,EGR_CELLS=128,MAX_PKT_BYTES=8192

# RAM wrapper shapes that the parameter ranges produce, and the SECDED data
# widths. Both coders include the code layout from rtl/include.
RAM_CONFIGS := DEPTH=32,WIDTH=144 DEPTH=256,WIDTH=288 DEPTH=512,WIDTH=288 DEPTH=2048,WIDTH=576 \
  DEPTH=64,WIDTH=128 DEPTH=512,WIDTH=256 DEPTH=1024,WIDTH=256 DEPTH=4096,WIDTH=512 DEPTH=256,WIDTH=13
SECDED_CONFIGS := DATA_W=8 DATA_W=64 DATA_W=128 DATA_W=256
SECDED_SOURCES = +incdir+rtl/include rtl/common/$(1).v

config_name = $(if $(filter default,$(1)),default,$(subst $(comma),-,$(subst =,,$(1))))
config_params = $(if $(filter default,$(1)),,$(addprefix -G,$(subst $(comma), ,$(1))))

# Lint and elaboration checks. Each kind has a command, given the top, its
# parameters and its sources, and the lines of its log shown on a failure.
CHECK_CMD_verilator = verilator --lint-only -Wall rtl/lint_waivers.vlt --top-module $(1) $(2) $(3) $(MACRO_STUBS)
CHECK_CMD_slang = slang -q --error-limit=50 -Werror --top $(1) $(subst -G,-G ,$(2)) $(3) $(MACRO_STUBS)
CHECK_CMD_elab = $(ELAB_CMD) --top $(1) $(2) $(3) $(MACRO_STUBS)
CHECK_SHOW_verilator := ^%
CHECK_SHOW_slang := error|warning
CHECK_SHOW_elab := ERROR|Warning

# $(call check_rule,group,kind,top,config,sources) adds one check to the group
define check_rule
.PHONY: $(1)-checks
$(1)-checks: $(BUILD)/$(1)/$(3).$(call config_name,$(4)).$(2).ok
$(BUILD)/$(1)/$(3).$(call config_name,$(4)).$(2).ok:
	@mkdir -p $$(@D)
	@if timeout $(STEP_TIMEOUT) $(call CHECK_CMD_$(2),$(3),$(call config_params,$(4)),$(5)) > $$(@:.ok=.log) 2>&1; then \
	  echo "PASS $(2) $(3) $(call config_name,$(4))"; touch $$@; \
	else \
	  echo "FAIL $(2) $(3) $(call config_name,$(4)), see $$(@:.ok=.log)"; \
	  grep -m 20 -E '$(CHECK_SHOW_$(2))' $$(@:.ok=.log); exit 1; \
	fi
endef

# $(call checks,group,kinds,top,configs,sources)
checks = $(foreach k,$(2),$(foreach c,$(4),$(eval $(call check_rule,$(1),$(k),$(3),$(c),$(5)))))

SIM_NAME := $(if $(SIM),$(SIM),$(SIM_DEFAULT))
# C++ optimization of the Verilator builds of make test, for example
# VERILATOR_CXX_OPT=-O0. Empty keeps Verilator's own (-Os).
VERILATOR_CXX_OPT ?=
verilator_build = verilator --binary --timing --assert -Wno-fatal -j {build_jobs} $(1) \
  -f {filelist} --top-module {top} {params} -Mdir {workdir}/obj $(2)
SIM_BUILD_verilator = $(call verilator_build,$(if $(VERILATOR_CXX_OPT),$(call cxx_opt,$(VERILATOR_CXX_OPT))))
SIM_RUN_verilator := {workdir}/obj/V{top} +verilator+seed+{seed} {plusargs}
SIM_PARAM_verilator := -G{name}={value}
cxx_opt = $(foreach v,OPT_FAST OPT_SLOW OPT_GLOBAL,-MAKEFLAGS $(v)=$(1))
# $(call run_tests,suites,selection,output folder,build command,run command,more options)
run_tests = python3 dv/run_tests.py --suites $(1) --select '$(2)' --jobs $(JOBS) --outdir $(3) \
  --sim-name $(SIM_NAME) --build-cmd='$(4)' --run-cmd='$(5)' --param-format='$(SIM_PARAM_$(SIM_NAME))' $(6)
SUITES := dv/tests/suite_*.txt
KNOWN_FAIL := dv/tests/known_fail.txt

.PHONY: all ci lint lint-full format format-check filelist-check elab test test-long coverage formal mutants \
  synth pnr versions clean

all: lint elab test

# Continuous integration: every step under the one make -j that .ci/run
# starts, sharing its jobserver, each into a log of its own. The steps with
# the longest single jobs start first, and the mutants follow the tests,
# whose results on the unchanged RTL are their baseline.
CI_STEPS := formal test coverage lint elab mutants
CI_START ?= $(shell date +%s)
CI_STEP_TARGETS := $(addprefix ci-,$(CI_STEPS))
.PHONY: ci $(CI_STEP_TARGETS)

ci: $(CI_STEP_TARGETS)

$(CI_STEP_TARGETS): ci-%:
	+@mkdir -p $(BUILD); start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory $* > $(BUILD)/ci_$*.log 2>&1 || status=1; \
	now=$$(date +%s); verdict=passed; [ $$status -eq 0 ] || verdict=failed; \
	echo "ci: $* $$verdict at $$(( now - $(CI_START) )) s, after $$(( now - start )) s"; \
	exit $$status

ci-mutants: ci-test

# Lint

# Checks of more than 10 s of CPU time, longest first as measured. Make starts
# the prerequisites of lint-checks in the order they are first named, so these
# start before the short ones and none of them is left to run alone at the end.
# A name that no check makes fails lint with no rule for its mark.
LINT_FIRST := sxb_xpt.RADIX16.verilator sxb_top.RADIX16.verilator sxb_top.RADIX8-NUM_CLASSES8.verilator \
  sxb_top.RADIX8-DATA_W256.verilator sxb_top.RADIX8-ITERATIONS2.verilator \
  sxb_top.RADIX8-CELL_BEATS16-ITERATIONS2.verilator sxb_top.RADIX8-ITERATIONS1.verilator \
  sxb_top.RADIX8-ING_CELLS64-EGR_CELLS128-MAX_PKT_BYTES8192.verilator \
  sxb_top.RADIX8-DATA_W64-ING_CELLS256-EGR_CELLS512.verilator sxb_top.RADIX8.verilator \
  sxb_top.RADIX8-CELL_BEATS16-ITERATIONS8.verilator sxb_top.RADIX8-CELL_BEATS16-ITERATIONS1.verilator \
  sxb_top.RADIX8-CELL_BEATS4-ITERATIONS1-ING_CELLS256-EGR_CELLS512.verilator \
  sxb_top.RADIX8-CELL_BEATS4-ITERATIONS2-ING_CELLS256-EGR_CELLS512.verilator \
  sxb_xpt.RADIX128.slang sxb_top.RADIX8-NUM_CLASSES1.verilator sxb_seq.default.verilator \
  sxb_top.RADIX4.verilator sxb_top.RADIX4-ING_CELLS16-EGR_CELLS32-MAX_PKT_BYTES2048.verilator
lint-checks: $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(LINT_FIRST)))

$(call checks,lint,verilator slang,sxb_top,$(LINT_CONFIGS),-f $(RTL_F))
$(call checks,lint,slang,sxb_top,default,-f $(RTL_F))
$(call checks,lint,verilator slang,sxb_xpt,$(XPT_CONFIGS),-f $(SCHED_F))
$(call checks,lint,slang,sxb_xpt,$(XPT_SLANG_CONFIGS),-f $(SCHED_F))
$(foreach u,$(UNITS),$(call checks,lint,verilator slang,$(u),default,-f $(RTL_F)))
$(call checks,lint,verilator slang,sxb_ram_sp,$(RAM_CONFIGS),rtl/common/sxb_ram_sp.v)
$(foreach u,sxb_secded_enc sxb_secded_dec,$(call checks,lint,verilator slang,$(u),$(SECDED_CONFIGS),$(call SECDED_SOURCES,$(u))))
$(call checks,lint-full,verilator,sxb_top,default,-f $(RTL_F))
$(call checks,lint-full,verilator,sxb_xpt,default,-f $(SCHED_F))

lint:
	@rm -f $(BUILD)/lint/*.ok
	@$(MAKE) --no-print-directory -k $(call sub_jobs,$(LINT_JOBS)) lint-checks format-check filelist-check
	@echo "lint passed"

lint-full: lint
	@rm -f $(BUILD)/lint-full/*.ok
	@$(MAKE) --no-print-directory -k lint-full-checks
	@echo "lint-full passed"

# Every RTL file is listed once, and every listed file exists
filelist-check:
	@listed=$$(echo $(RTL_FILES) | tr ' ' '\n' | sort); \
	present=$$(ls rtl/common/*.v rtl/units/*.v | sort); \
	missing=$$(comm -13 <(echo "$$listed" | sort -u) <(echo "$$present")); \
	absent=$$(comm -23 <(echo "$$listed" | sort -u) <(echo "$$present")); \
	twice=$$(echo "$$listed" | uniq -d); \
	for f in $$missing; do echo "not in a file list: $$f"; done; \
	for f in $$absent; do echo "listed but absent: $$f"; done; \
	for f in $$twice; do echo "listed twice: $$f"; done; \
	if [ -n "$$missing$$absent$$twice" ]; then echo "FAIL filelist-check"; exit 1; fi; \
	echo "filelist-check passed"

# Formatting

FORMAT_FILES = $(sort $(wildcard rtl/*/*.v rtl/*/*/*.v dv/checkers/*.sv dv/checkers/*.v dv/checkers/*/*.sv))

format:
	@for f in $(FORMAT_FILES); do verible-verilog-format --inplace $$f || exit 1; done

format-check:
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; \
	if [ $$bad -ne 0 ]; then echo "FAIL format-check (run make format)"; exit 1; fi; \
	echo "format-check passed ($(words $(FORMAT_FILES)) files)"

# Elaboration by synthesis

$(call checks,elab,elab,sxb_top,$(ELAB_CONFIGS),-f $(RTL_F))
$(call checks,elab,elab,sxb_ram_sp,$(RAM_CONFIGS),rtl/common/sxb_ram_sp.v)
$(foreach u,sxb_secded_enc sxb_secded_dec,$(call checks,elab,elab,$(u),$(SECDED_CONFIGS),$(call SECDED_SOURCES,$(u))))

elab:
	@rm -f $(BUILD)/elab/*.ok
	@$(MAKE) --no-print-directory -k $(call sub_jobs,$(LINT_JOBS)) elab-checks
	@echo "elab passed"

# Tests

test:
	@$(call run_tests,$(SUITES),$(T),$(BUILD)/test,$(SIM_BUILD_$(SIM_NAME)),$(SIM_RUN_$(SIM_NAME)),\
	  --known $(KNOWN_FAIL) $(if $(SEED),--seed $(SEED)) $(if $(MEM_GB),--mem-gb $(MEM_GB)))

# Long runs, not part of CI
test-long:
	@$(MAKE) --no-print-directory test SUITES='dv/tests/long_*.txt'

# Coverage on Verilator. Each testbench and parameter set is built once,
# counting lines, branches, the cover points of COV_POINTS and toggles, and
# every test of COV_TESTS and COV_TOGGLE_TESTS runs once on those builds. The
# report takes lines, branches and cover points from the tests of COV_TESTS
# only, and the toggles of COV_TOGGLE_UNITS from those of COV_TOGGLE_TESTS
# only. A test that fails is left out of the figures, which are still
# printed, and fails the target. With JOBS=2 on two cores the target took
# 2,576 CPU seconds, against 3,273 s with separate line and toggle builds.
# A run of other test lists sets COV_SCOPE=subset, which lists a line or
# branch total below the target or a missed cover point instead of failing.
COV_DIR := $(BUILD)/coverage
COV_TESTS := dv/coverage/tests.txt
COV_TOGGLE_TESTS := dv/coverage/toggle_tests.txt
COV_TOGGLE_UNITS := rtl/units/sxb_top.v rtl/units/sxb_bk_prefix.v rtl/common/sxb_secded_enc.v \
  rtl/common/sxb_secded_dec.v
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_POINTS := dv/coverage/sxb_cover.sv
COV_TARGET ?= 90
COV_SCOPE ?= full
COV_BUILD_TIMEOUT ?= 3600
# The C++ is compiled without optimization. The test sequence of tb_top becomes
# one coroutine of about 150,000 lines, which takes more than five CPU
# minutes at -Os and under one at -O0. At -O1 the C++ of tb_sched took five
# times as long and that of tb_top more than twice, which faster tests did
# not repay.
COV_CXX_OPT ?= -O0
# Toggles are counted on every bit of a signal up to 4,096 bits wide, so the
# flattened port buses of the top are counted too.
# A control file turns every kind of coverage off at once, so toggles outside
# COV_TOGGLE_UNITS are cut by turning coverage off on the lines that declare
# signals at module level elsewhere, which hold no line or branch point.
# Counted everywhere, those toggles made the tests two to four times slower.
COV_TOGGLE_OFF = $(COV_DIR)/toggle_off.vlt
COV_BUILD = $(call verilator_build,dv/coverage/coverage.vlt $(COV_TOGGLE_OFF),$(call cxx_opt,$(COV_CXX_OPT)) \
  --coverage-line --coverage-toggle --coverage-max-width 4096 --coverage-user $(COV_POINTS))
COV_RUN := {workdir}/obj/V{top} +verilator+seed+{seed} +verilator+coverage+file+{outdir}/{test}.dat {plusargs}
cov_tests = $(subst $(space),$(comma),$(strip $(shell sed 's/\#.*//' $(1) | awk 'NF && !seen[$$1]++ { print $$1 }')))

coverage: SIM_NAME := verilator
coverage:
	@rm -rf $(COV_DIR)/*/*.dat $(COV_DIR)/*/*.log $(COV_DIR)/merged.dat $(COV_DIR)/toggle.dat
	@mkdir -p $(COV_DIR)/tests
	@python3 dv/coverage/toggle_off.py $(filter-out $(COV_TOGGLE_UNITS),$(RTL_FILES)) $(COV_POINTS) \
	  > $(COV_TOGGLE_OFF).new
	@cmp -s $(COV_TOGGLE_OFF).new $(COV_TOGGLE_OFF) || mv $(COV_TOGGLE_OFF).new $(COV_TOGGLE_OFF)
	@start=$$(date +%s); status=0; \
	$(call run_tests,$(SUITES),$(call cov_tests,$(COV_TESTS) $(COV_TOGGLE_TESTS)),$(COV_DIR)/tests,$(COV_BUILD),\
	  $(COV_RUN),--build-timeout $(COV_BUILD_TIMEOUT)) | tee $(COV_DIR)/tests/run.log || status=1; \
	python3 dv/coverage/report.py --runs $(COV_DIR)/tests=$(COV_TESTS) \
	  --toggle-runs $(COV_DIR)/tests=$(COV_TOGGLE_TESTS) --merged $(COV_DIR)/merged.dat \
	  --toggle-merged $(COV_DIR)/toggle.dat --exclusions $(COV_EXCLUSIONS) --covers $(COV_POINTS) \
	  --units $(RTL_FILES) --toggle-units $(COV_TOGGLE_UNITS) --target $(COV_TARGET) \
	  --scope $(COV_SCOPE) --uncovered $(COV_DIR)/uncovered.txt | tee $(COV_DIR)/summary.txt || status=1; \
	echo "coverage took $$(( $$(date +%s) - start )) s with $(JOBS) jobs"; \
	exit $$status

# Formal proofs: every dv/formal/*/*.sby runs from its own folder into
# $(BUILD)/formal/<folder>_<name>, one proof per job. Only a proof that ends in
# PASS passes, and one cut by the time limit fails.
#
# The proofs start longest first, by the CPU seconds on the "# cpu" line of
# each .sby, and a proof without that line starts before all of them. The time
# limit counts from a proof's own start, so a proof waiting for a job slot
# loses none of it.
FORMAL_SBY = $(sort $(wildcard dv/formal/*/*.sby))
hash := \#
FORMAL_ORDER = $(shell for f in $(FORMAL_SBY); do \
  awk -v f=$$f 'BEGIN { c = -1 } $$1 == "$(hash)" && $$2 == "cpu" { c = $$3 } END { print (c < 0 ? 1e9 : c), f }' $$f; \
  done | sort -k1,1nr -k2,2 | awk '{ print $$2 }')
formal_name = $(notdir $(patsubst %/,%,$(dir $(1))))_$(basename $(notdir $(1)))
FORMAL_PROOFS = $(foreach f,$(FORMAL_ORDER),$(call formal_name,$(f)))
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIMEOUT ?= 3600

formal:
	@if [ -z "$(FORMAL_SBY)" ]; then echo "FAIL formal: no proof found"; exit 1; fi
	@mkdir -p $(BUILD)/formal
	@rm -f $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -k $(call sub_jobs,$(FORMAL_JOBS)) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  grep -qs '^PASS' $(BUILD)/formal/$$proof.result || { echo "failed: $$proof"; status=1; }; \
	done; \
	[ $$status -eq 0 ] || { echo "FAIL formal"; exit 1; }; \
	echo "formal passed ($(words $(FORMAL_PROOFS)) proofs)"

define formal_rule
.PHONY: formal-$(call formal_name,$(1))
formal-$(call formal_name,$(1)):
	@mkdir -p $(BUILD)/formal
	@proof=$(call formal_name,$(1)); work=$(abspath $(BUILD))/formal/$$$$proof; \
	mode=$$$$(awk '$$$$1 == "mode" { print $$$$2 }' $(1)); \
	depth=$$$$(awk '$$$$1 == "depth" { print $$$$2 }' $(1)); \
	case "$$$$mode" in \
	  bmc) kind="bounded, depth $$$${depth:-20}";; \
	  prove) kind="unbounded, k $$$${depth:-20}";; \
	  cover) kind="cover, depth $$$${depth:-20}";; \
	  *) kind="mode $$$$mode";; \
	esac; \
	start=$$$$(date +%s); \
	TIMEFORMAT='%0U %0S'; \
	{ time { ( cd $(dir $(1)) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$$$work $(notdir $(1)) ) \
	  > $(BUILD)/formal/$$$$proof.log 2>&1; }; } 2> $(BUILD)/formal/$$$$proof.cpu; \
	code=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	cpu=$$$$(awk '{ print $$$$1 + $$$$2 }' $(BUILD)/formal/$$$$proof.cpu); \
	result=$$$$(awk 'NR == 1 { print $$$$1 }' $$$$work/status 2>/dev/null); \
	[ $$$$code -eq 124 ] && result=TIMEOUT; \
	verdict=FAIL; \
	if [ $$$$code -eq 0 ] && [ "$$$$result" = PASS ] && { [ "$$$$mode" = bmc ] || [ "$$$$mode" = prove ] || [ "$$$$mode" = cover ]; }; then \
	  verdict=PASS; fi; \
	line=$$$$(printf '%-4s %-24s %-8s %-20s %5d s, cpu %s s' $$$$verdict $$$$proof "$$$${result:-ERROR}" "$$$$kind" \
	  $$$$seconds "$$$${cpu:--}"); \
	echo "$$$$line" > $(BUILD)/formal/$$$$proof.result; \
	echo "$$$$line"; \
	[ $$$$verdict = PASS ] || { echo "     see $(BUILD)/formal/$$$$proof.log"; exit 1; }
endef

$(foreach f,$(FORMAL_SBY),$(eval $(call formal_rule,$(f))))

# Synthesis, not part of CI

SYNTH_DIR := $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)
SYNTH_MAX_GB ?= 10
SYNTH_MAX_MINUTES ?= 120

# Bottom-up: the per-port units and the crossbar are synthesized once and
# stand in the default build as timed black boxes, written from their
# netlists. The tile is built once inside each run that holds the array and
# timed there in place, because nets into black boxes get no buffers and the
# row and column broadcasts would not be timed as layout builds them. The
# sequencer and the register block are synthesized alone for their own
# figures and flattened into the default build.
SYNTH_BLOCKS := sxb_ing sxb_voq sxb_egr sxb_xbar
SYNTH_RUNS := sxb_tile $(SYNTH_BLOCKS) sxb_seq sxb_csr sxb_xpt sxb_top
SYNTH_FILES_sxb_tile := $(SCHED_F)
SYNTH_FILES_sxb_xpt := $(SCHED_F)
SYNTH_PARAMS_sxb_xpt := RADIX=64
# Every node of the prefix trees is kept as well. Flattened, synthesis folds
# the column prefix at RADIX 64 into a chain of 26 OR gates.
SYNTH_KEEP_sxb_xpt := sxb_tile sxb_bk_node
SYNTH_KEEP_sxb_top := sxb_tile sxb_bk_node
SYNTH_MODELS_sxb_top := $(SYNTH_BLOCKS)

# Registers of the grant and accept steps in a tile, the grant keys loaded
# for the next grant step and the snapshot
SYNTH_GROUPS := grant=*u_garb*garb_uc_q*,*u_garb*garb_mc_q*,*u_garb*garb_hold_q* \
  accept=*u_aarb*aarb_acc_uc_q*,*u_aarb*aarb_acc_mc_q* \
  keys=*u_garb*garb_therm_q*,*u_garb*garb_uc_key_q*,*u_garb*garb_mc0_key_q*,*u_garb*garb_mc1_key_q* \
  snapshot=*tile_uc_*,*tile_hc_*,*garb_el_*,*garb_hc_*,*garb_mc1_pos_q*,*garb_mc1_turn_q*,*garb_mc1_ptr_q*,*garb_use_hc_q*
SYNTH_GROUPS_sxb_tile := $(SYNTH_GROUPS)
SYNTH_GROUPS_sxb_xpt := $(SYNTH_GROUPS)
SYNTH_GROUPS_sxb_top := $(SYNTH_GROUPS)

# Units of the default build, by the names of the registers and black box
# pins that its failing paths end at
SYNTH_OWNERS_sxb_top := sxb_tile=*u_tile/* sxb_xpt=u_xpt.* sxb_seq=u_seq.* sxb_csr=u_csr.* \
  sxb_ing=*u_ing/* sxb_voq=*u_voq/* sxb_egr=*u_egr/* sxb_xbar=u_xbar/* sxb_top=*
SYNTH_OWNERS_sxb_xpt := sxb_tile=*u_tile/* sxb_xpt=*

# The array run needs no model and takes about as long as all the others
# together, so it runs beside them, with threads of its own. Its output goes
# to a log of its own.
SYNTH_BESIDE := sxb_xpt
SYNTH_BESIDE_THREADS ?= $(SYNTH_THREADS)

synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@status=0; pids=; \
	for run in $(SYNTH_BESIDE); do \
	  $(MAKE) --no-print-directory synth-$$run SYNTH_THREADS=$(SYNTH_BESIDE_THREADS) \
	    > $(SYNTH_DIR)/beside_$$run.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for run in $(filter-out $(SYNTH_BESIDE),$(SYNTH_RUNS)); do \
	  $(MAKE) --no-print-directory synth-$$run || status=1; \
	  if echo " $(SYNTH_BLOCKS) " | grep -q " $$run "; then \
	    $(MAKE) --no-print-directory synth-model-$$run || status=1; \
	  fi; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for run in $(SYNTH_BESIDE); do cat $(SYNTH_DIR)/beside_$$run.log; done; \
	echo; for run in $(SYNTH_RUNS); do \
	  cat $(SYNTH_DIR)/$$run.summary.txt 2>/dev/null || echo "$$run: failed"; \
	done; \
	[ $$status -eq 0 ] || { echo "FAIL synth"; exit 1; }; \
	echo "reports in $(SYNTH_DIR)"

define synth_rule
.PHONY: synth-$(1) synth-model-$(1)
synth-$(1):
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(1).*
	@echo "synthesis $(1) $(or $(SYNTH_PARAMS_$(1)),default)"
	@for model in $(SYNTH_MODELS_$(1)); do \
	  [ -f $(SYNTH_DIR)/$$$$model.lib ] || { echo "FAIL $(1): no model of $$$$model"; exit 1; }; \
	done
	@python3 syn/run_limited.py --max-gb $(SYNTH_MAX_GB) --max-minutes $(SYNTH_MAX_MINUTES) \
	  --log $(SYNTH_DIR)/$(1).log --usage $(SYNTH_DIR)/$(1).usage -- \
	  $(call SYNTH_CMD,$(1),$(or $(SYNTH_FILES_$(1)),$(RTL_F)),$(SYNTH_DIR)) \
	  || { tail -20 $(SYNTH_DIR)/$(1).log; exit 1; }
	@$(call SYNTH_SUMMARY,$(1)) --title "$(1) $(or $(SYNTH_PARAMS_$(1)),default)"

synth-model-$(1):
	@python3 syn/run_limited.py --max-gb $(SYNTH_MAX_GB) --max-minutes $(SYNTH_MAX_MINUTES) \
	  --log $(SYNTH_DIR)/$(1).model.log --usage $(SYNTH_DIR)/$(1).model.usage -- \
	  $(call SYNTH_MODEL_CMD,$(1),$(SYNTH_DIR)/$(1).v,$(SYNTH_DIR)/$(1).lib,$(SYNTH_MODELS_$(1))) \
	  || { tail -20 $(SYNTH_DIR)/$(1).model.log; exit 1; }
endef

$(foreach r,$(SYNTH_RUNS),$(eval $(call synth_rule,$(r))))

# Place and route, not part of CI. Each block is synthesized, laid out to a
# routed and filled layout by the flow of syn/pnr/CONFIG/config.mk, timed at
# both corners and proved equal to its RTL. The synthesis document (Place and
# route) says why the RADIX 8 build goes unit by unit and the array at a
# reduced size.

PNR_DIR := $(BUILD)/pnr
PNR_SDC := syn/pnr/sxb_pnr.sdc
PNR_SYNTH_SDC := syn/pnr/reset_cut.sdc
PNR_REPORT_TCL := syn/pnr/report.tcl
PNR_THREADS ?= 4
PNR_MAX_GB ?= 10
PNR_MAX_MINUTES ?= 120
PNR_EQUIV_SECONDS ?= 1800

PNR_CONFIGS := r8 xpt16
PNR_PARAMS_r8 := RADIX=8 ING_CELLS=64 EGR_CELLS=128 MAX_PKT_BYTES=8192
PNR_FILES_r8 := $(RTL_F)
PNR_UNITS_r8 := sxb_ing sxb_voq sxb_egr sxb_xbar sxb_seq sxb_csr
PNR_PARAMS_xpt16 := RADIX=8
PNR_FILES_xpt16 := $(SCHED_F)
PNR_UNITS_xpt16 := sxb_xpt
PNR_BLOCKS := $(foreach c,$(PNR_CONFIGS),$(addprefix $(c).,$(PNR_UNITS_$(c))))

pnr_limited = python3 syn/run_limited.py --max-gb $(PNR_MAX_GB) --max-minutes $(PNR_MAX_MINUTES) \
  --log $(1).log --usage $(1).usage --

PNR_TEST_F := dv/tb/top_netlist.f
PNR_TEST_ARGS := +pkts=12 +seed=2
PNR_TEST_DIR := $(PNR_DIR)/r8/sxb_top

pnr:
	@mkdir -p $(PNR_DIR)
	@status=0; \
	for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block || status=1; done; \
	$(MAKE) --no-print-directory pnr-netlist || status=1; \
	python3 syn/pnr/summary.py --out $(PNR_DIR)/summary.txt --test $(PNR_TEST_DIR)/test.log \
	  $(addprefix $(PNR_DIR)/,$(subst .,/,$(PNR_BLOCKS))) || status=1; \
	[ $$status -eq 0 ] || { echo "FAIL pnr"; exit 1; }; \
	echo "pnr passed"

# The whole RADIX 8 build synthesized flat, for the netlist test. The test
# starts from unknown state and checks that every control output is known
# after reset before it sends its packets.
.PHONY: pnr-netlist
pnr-netlist:
	@rm -rf $(PNR_TEST_DIR)
	@mkdir -p $(PNR_TEST_DIR)/synth
	@echo "pnr r8 sxb_top: synthesis"
	@$(call pnr_limited,$(PNR_TEST_DIR)/synth) \
	  $(call PNR_SYNTH_TOP_CMD,sxb_top,$(PNR_PARAMS_r8),$(RTL_F),$(PNR_TEST_DIR)/synth) \
	  || { tail -20 $(PNR_TEST_DIR)/synth.log; exit 1; }
	@echo "pnr r8 sxb_top: netlist test"
	@$(call pnr_limited,$(PNR_TEST_DIR)/test) \
	  $(call PNR_SIM_CMD,$(PNR_TEST_F),tb_netlist,1,$(PNR_TEST_DIR)/synth/sxb_top.v $(PNR_TEST_ARGS)) \
	  || { tail -20 $(PNR_TEST_DIR)/test.log; exit 1; }
	@grep -q '^TEST PASSED' $(PNR_TEST_DIR)/test.log || { tail -20 $(PNR_TEST_DIR)/test.log; exit 1; }

define pnr_rule
.PHONY: pnr-$(1).$(2)
pnr-$(1).$(2):
	@rm -rf $(PNR_DIR)/$(1)/$(2)
	@mkdir -p $(PNR_DIR)/$(1)/$(2)/synth $(PNR_DIR)/$(1)/$(2)/equiv/in
	@echo "pnr $(1) $(2): synthesis"
	@$(call pnr_limited,$(PNR_DIR)/$(1)/$(2)/synth) \
	  $(call PNR_SYNTH_CMD,$(2),$(PNR_PARAMS_$(1)),$(PNR_FILES_$(1)),$(PNR_DIR)/$(1)/$(2)/synth) \
	  || { tail -20 $(PNR_DIR)/$(1)/$(2)/synth.log; exit 1; }
	@echo "pnr $(1) $(2): layout"
	@env PNR_UNIT=$(2) PNR_NETLIST=$(abspath $(PNR_DIR)/$(1)/$(2)/synth/$(2).v) \
	  $(call pnr_limited,$(PNR_DIR)/$(1)/$(2)/flow) \
	  $(call PNR_FLOW_CMD,syn/pnr/$(1)/config.mk,$(PNR_DIR)/$(1)/$(2)) \
	  || { tail -20 $(PNR_DIR)/$(1)/$(2)/flow.log; exit 1; }
	@echo "pnr $(1) $(2): timing"
	@$(call pnr_limited,$(PNR_DIR)/$(1)/$(2)/report) \
	  $(call PNR_REPORT_CMD,$(PNR_DIR)/$(1)/$(2)/results/asap7/$(1)_$(2)/base,$(PNR_DIR)/$(1)/$(2)/reports/asap7/$(1)_$(2)/base,$(PNR_DIR)/$(1)/$(2)/figures.txt) \
	  || { tail -20 $(PNR_DIR)/$(1)/$(2)/report.log; exit 1; }
	@echo "pnr $(1) $(2): equivalence"
	@cp $(PNR_DIR)/$(1)/$(2)/results/asap7/$(1)_$(2)/base/6_final.v $(PNR_DIR)/$(1)/$(2)/equiv/in/routed.v
	@cp -r $(PNR_DIR)/$(1)/$(2)/synth/stages $(PNR_DIR)/$(1)/$(2)/equiv/in/stages
	@$(call PNR_REF_CMD,$(2),$(PNR_PARAMS_$(1)),$(PNR_FILES_$(1)),$(PNR_DIR)/$(1)/$(2)/equiv) \
	  > $(PNR_DIR)/$(1)/$(2)/equiv/ref.log 2>&1 || { tail -20 $(PNR_DIR)/$(1)/$(2)/equiv/ref.log; exit 1; }
	@$(call PNR_EQUIV_JOB,$(2),$(PNR_DIR)/$(1)/$(2)/equiv)
	@status=0; ( $(call PNR_EQUIV_CMD,$(PNR_DIR)/$(1)/$(2)/equiv) ) > $(PNR_DIR)/$(1)/$(2)/equiv/run.log 2>&1 \
	  || status=$$$$?; echo $$$$status > $(PNR_DIR)/$(1)/$(2)/equiv/exit; \
	  [ $$$$status -eq 0 ] || { tail -20 $(PNR_DIR)/$(1)/$(2)/equiv/run.log; exit 1; }
endef

$(foreach c,$(PNR_CONFIGS),$(foreach u,$(PNR_UNITS_$(c)),$(eval $(call pnr_rule,$(c),$(u)))))


versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; verible-verilog-format --version | head -1; sby --version; yosys -V

clean:
	rm -rf $(BUILD)

# Mutants: every row of dv/mutants/table.tsv on its own copy of rtl/. The tests
# named in the table pass on the unchanged RTL first, so the rows can run side
# by side without sharing a log. A test whose log from make test in this build
# folder is newer than every source and ends in a pass is not run again
# (dv/mutants/baseline.py), so CI can run make test before the mutants.
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_JOBS ?= $(JOBS)
MUTANT_SURVIVORS := dv/mutants/survivors.txt
# Seconds of each row in a past run. Rows start longest first, and rows not
# listed start before all others. make mutants writes the times of its own run
# to $(BUILD)/mutants/times.tsv.
MUTANT_TIMES := dv/mutants/times.tsv

.PHONY: mutants
mutant-%:
	@bash dv/mutants/run.sh $*

mutants:
	@rm -rf $(BUILD)/mutants/baseline $(BUILD)/mutants/results.tsv $(BUILD)/mutants/times.tsv
	@tests=$$(tail -n +2 $(MUTANT_TABLE) | cut -f7 | sort -u); \
	python3 dv/mutants/baseline.py --suites $(SUITES) --outdir $(BUILD)/test --marks $(BUILD)/mutants/baseline \
	  --sim-name $(SIM_NAME) --build-cmd='$(SIM_BUILD_$(SIM_NAME))' --run-cmd='$(SIM_RUN_$(SIM_NAME))' \
	  --param-format='$(SIM_PARAM_$(SIM_NAME))' $$tests
	@tail -n +2 $(MUTANT_TABLE) | cut -f1 | \
	  awk 'NR == FNR { if ($$1 !~ /^#/) seconds[$$1] = $$2; next } { print ($$1 in seconds) ? seconds[$$1] : "inf", $$1 }' \
	  $(MUTANT_TIMES) - | sort -s -g -r -k1,1 | cut -d' ' -f2 | sed 's/^/mutant-/' | \
	  xargs $(MAKE) --no-print-directory -k $(call sub_jobs,$(MUTANT_JOBS)) > /dev/null || true
	@sort $(BUILD)/mutants/results.tsv | grep -v '^id' | column -t -s $$'\t'
	@killed=$$(grep -c $$'\tkilled\t' $(BUILD)/mutants/results.tsv || true); \
	total=$$(tail -n +2 $(MUTANT_TABLE) | wc -l); \
	echo "mutants: $$killed of $$total killed"; \
	bad=0; for id in $$(tail -n +2 $(MUTANT_TABLE) | cut -f1); do \
	  grep -q "^$$id"$$'\t' $(BUILD)/mutants/results.tsv || { echo "no result: $$id"; bad=1; }; \
	done; \
	for id in $$(grep -v $$'\tkilled\t' $(BUILD)/mutants/results.tsv | grep -v '^id' | cut -f1); do \
	  reason=$$(grep "^$$id " $(MUTANT_SURVIVORS) | cut -d' ' -f2-); \
	  if [ -n "$$reason" ]; then echo "listed $$id: $$reason"; else echo "not killed and not listed: $$id"; bad=1; fi; \
	done; \
	[ $$bad -eq 0 ] || { echo "FAIL mutants"; exit 1; }

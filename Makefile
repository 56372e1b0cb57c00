# =============================================================================
# Makefile
# Lint, elaboration, tests, coverage, formal, models and mutants
# =============================================================================

TOP        := kun_dcls_top
FILELIST   := rtl/kun_dcls.f
BUILD      := build
PYTHON     ?= python3
JOBS       ?= 4

# Lint waivers, each with its reason, live in the waiver file.
VLT_WAIVER := rtl/lint_waivers.vlt

# Reduced sizes for layout, linted and elaborated beside the shipped ones
REDUCED    := SB_ENTRIES=32 SHADOW_CSRS=8 AXI_OUTSTANDING=4
REDUCED_READ = read_slang --top $(TOP) --unroll-limit=1000000 $(addprefix -G ,$(REDUCED)) -f $(FILELIST)
MACRO_READ   = read_slang --top $(TOP) --unroll-limit=1000000 -D KUN_SRAM_MACRO -f $(FILELIST) -f rtl/lib/kun_macro_models.f

# Every Verilator build compiles the same runtime library. ccache keeps one
# copy of each object in the build folder, so only the first build of a run
# compiles it. OBJCACHE is looked up as each recipe starts, because .ci/run
# installs ccache while make ci runs.
export OBJCACHE    = $(if $(shell command -v ccache),ccache)
export CCACHE_DIR := $(abspath $(BUILD))/ccache

.PHONY: ci ci-install lint elab test test-unit test-top-landing top-build mutants coverage formal formal-ci
.PHONY: test-top test-targets test-random test-lockstep test-rollback inject
.PHONY: model mutants-list synth pnr pnr-corners pnr-report gate-sim gate-reset clean

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------

# One graph of concurrent targets, each target's output held until it ends.
# Every check starts at once: the formal runs, lint, elaboration, the mutant
# pool, the unit tests and the top-level tests, and the coverage merge
# follows the tests. The top-level tests build both models side by side and
# start each run as soon as the model it needs is ready. A mutant that
# overruns its 30-minute wall-clock limit fails the run. Make keeps going
# past a failed target, so one run reports every failure.
#
# The sby runs and the mutants have wall-clock time-outs and the simulations
# have none, so the proofs, the mutants, lint, elaboration and the top-level
# builds run at normal priority and take the cores first. The unit tests and
# the top-level simulation runs, each pool longest first, fill what is left.
#
# .ci/run passes CI_INSTALL=ci-install, so the packages of .ci/install go in
# beside the formal runs, lint and elaboration, and the mutants and tests,
# which need them, start once it has ended.
TEST_NICE  ?=
SIM_NICE   ?= 0
CI_INSTALL ?=
ci:
	$(MAKE) --no-print-directory -k -j -Otarget formal-ci lint elab mutants coverage \
	  TEST_NICE="nice -n 10" SIM_NICE=10

ci-install:
	.ci/install

mutants test-unit test-top-landing: | $(CI_INSTALL)

lint:
	verilator --lint-only -Wall --top-module $(TOP) $(VLT_WAIVER) -f $(FILELIST)
	verilator --lint-only -Wall --top-module $(TOP) -DKUN_SRAM_MACRO $(VLT_WAIVER) -f $(FILELIST) -f rtl/lib/kun_macro_models.f
	slang --top $(TOP) -f $(FILELIST)
	slang --top $(TOP) -DKUN_SRAM_MACRO -f $(FILELIST) -f rtl/lib/kun_macro_models.f
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(REDUCED)) $(VLT_WAIVER) -f $(FILELIST)
	slang --top $(TOP) $(addprefix -G ,$(REDUCED)) -f $(FILELIST)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	yosys -q -l $(BUILD)/elab/reduced.log -p '$(REDUCED_READ); script syn/elab_checks.ys'
	yosys -q -l $(BUILD)/elab/macro.log -p '$(MACRO_READ); script syn/elab_checks.ys'

test: test-unit test-top-landing

test-unit:
	$(TEST_NICE) $(PYTHON) -m pytest -q -n $(JOBS) --dist loadgroup dv/unit

# Top-level tests marked full (the long sweeps and the split-mode lock runs) are
# left out and listed at the end of the run and in build/top/full_only.txt.
test-top-landing:
	KUN_TARGET="make test" KUN_TOP_JOBS=$(JOBS) KUN_SIM_NICE=$(SIM_NICE) \
	  $(PYTHON) -m pytest -q -m "not full" dv/top

top-build:
	KUN_TOP_JOBS=$(JOBS) $(PYTHON) -m dv.top.top_build

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --ci --jobs $(JOBS)

# Every test build has Verilator line coverage on, and every run writes a
# coverage file into its own folder. The merge takes rtl/ only, applies the
# exclusions, each with its reason, and fails below 90% of the lines or of
# the branches of the whole design.
#
# build/ also keeps the coverage files of other test targets, so each make
# coverage names its run, and the tests it starts list their files under
# that name. The merge reads that list alone and fails when it is missing or
# names no file that exists.
COVERAGE_GOAL := 90
coverage: export KUN_COVERAGE_RUN := $(shell date -u +%Y%m%dT%H%M%S.%N)-$(shell echo $$PPID)
coverage: test
	$(PYTHON) dv/coverage/report.py --goal $(COVERAGE_GOAL)

# Each sby run fails on a counterexample, an unreached cover, an undecided
# proof, an error or its time-out. The cover runs show that the environment
# of each proof reaches the cases it is about. JOBS runs go at once, longest
# first, and a failed run does not stop the others.
FORMAL_RUNS    := sb_gate ckpt_stack ckpt_cover_restore ckpt_cover ckpt_ghost sb_cover split_carry
FORMAL_CI_RUNS := $(FORMAL_RUNS)
CKPT_SBY       := dv/unit/checkpoint/formal/ckpt_stack.sby
SB_SBY         := dv/formal/sb_gate.sby

formal:
	$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(addprefix formal-,$(FORMAL_RUNS))

formal-ci:
	$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget $(addprefix formal-,$(FORMAL_CI_RUNS))

formal-ckpt_stack formal-ckpt_ghost formal-ckpt_cover formal-ckpt_cover_restore formal-sb_gate formal-sb_cover formal-split_carry: formal-%:
	mkdir -p $(BUILD)/formal
	sby -f $(SBY_$*) -d $(BUILD)/formal/$* $(TASK_$*)

SBY_ckpt_stack          := $(CKPT_SBY)
SBY_ckpt_ghost          := $(CKPT_SBY)
SBY_ckpt_cover          := $(CKPT_SBY)
SBY_ckpt_cover_restore  := $(CKPT_SBY)
SBY_sb_gate             := $(SB_SBY)
SBY_sb_cover            := $(SB_SBY)
SBY_split_carry         := dv/formal/split_carry.sby
TASK_ckpt_stack         := prove
TASK_ckpt_ghost         := ghost
TASK_ckpt_cover         := cover
TASK_ckpt_cover_restore := cover_restore
TASK_sb_gate            := gate
TASK_sb_cover           := cover

# -----------------------------------------------------------------------------
# Outside the per-landing run
# -----------------------------------------------------------------------------

# The Murphi models of the rollback and store-gate protocols, with rumur
model:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(CURDIR)/$(BUILD)/model

# Every top-level test, the sweeps and the cover-point merge among them
test-top:
	KUN_TARGET="make test-top" KUN_TOP_JOBS=$(JOBS) $(PYTHON) -m pytest -q dv/top

# Every test program at skews 1 and 4 in error-free mode 2, and the gating runs
test-targets:
	KUN_TARGET="make test-targets" KUN_TOP_JOBS=$(JOBS) $(PYTHON) -m pytest -q dv/top/test_targets.py

# Every fixed seed of the random programs. RANDOM_SEEDS=n adds n more.
RANDOM_SEEDS ?= 0
test-random:
	KUN_TARGET="make test-random" KUN_TOP_JOBS=$(JOBS) KUN_RANDOM_SEEDS=$(RANDOM_SEEDS) \
	  $(PYTHON) -m pytest -q dv/top/test_random.py

# Every program at every skew in mode 1
test-lockstep:
	KUN_TARGET="make test-lockstep" KUN_TOP_JOBS=$(JOBS) KUN_LOCK_ALL=1 \
	  $(PYTHON) -m pytest -q dv/top/test_lockstep.py

# Every directed mode 2 mismatch at every skew, about 80 top-level runs
test-rollback:
	KUN_TARGET="make test-rollback" KUN_TOP_JOBS=$(JOBS) KUN_ROLLBACK_ALL=1 \
	  $(PYTHON) -m pytest -q dv/top/test_rollback.py

# Single transient faults in mode 2 on every program at skews 1 to 4. The
# per-landing set runs a subset of 48 of them.
inject:
	KUN_TARGET="make inject" KUN_TOP_JOBS=$(JOBS) KUN_INJECT_FULL=1 \
	  $(PYTHON) -m pytest -q dv/top/test_inject.py

# The OpenROAD flow scripts are found through FLOW_HOME. UNIT picks the
# module that synth and pnr take, the whole design by default.
UNIT      ?= $(TOP)
FLOW       = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT)
FLOW_OUT   = asap7/$(UNIT)/base
METRICS    = detailedroute__route__drc_errors|finish__timing__(setup|hold)__(ws|tns)

# make synth fails unless the summary gives the setup (wns), recovery and
# removal slack once each, as a number, and none of them is negative.
SYNTH_CHECK = awk 'BEGIN { fail = "synth check failed: " } \
	  $$1 ~ /^(wns|recovery|removal)$$/ && $$NF == "ps" { \
	    seen[$$1]++; \
	    if ($$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/) { print fail $$1 " figure " $$2; bad = 1 } \
	    else if ($$2 < 0) { print fail $$1 " slack " $$2 " ps"; bad = 1 } } \
	  END { split("wns recovery removal", names); \
	    for (i = 1; i <= 3; i++) if (seen[names[i]] != 1) { \
	      print fail seen[names[i]] + 0 " " names[i] " figures"; bad = 1 } \
	    exit bad }'

synth:
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth CORNERS= RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=timing run
	cat $(BUILD)/synth/reports/$(FLOW_OUT)/synth_summary.txt
	$(SYNTH_CHECK) $(BUILD)/synth/reports/$(FLOW_OUT)/synth_summary.txt

# The flow's final report gives each slack over both corners. pnr-corners
# times the final database and parasitics again at each corner alone, into
# 6_corners.rpt of the layout's report folder, and can be run by itself on
# a finished layout of UNIT in PNR_BUILD.
PNR_BUILD ?= $(BUILD)/pnr
CORNER_RUN = RUN_SCRIPT=$(CURDIR)/syn/corners.tcl RUN_LOG_NAME_STEM=6_corners run

# CUT names submodules that a layout of UNIT leaves out. UNIT is synthesized
# with them as black boxes in build/cut, syn/cut.py removes their instances
# and makes ports of the nets that joined them to the remaining logic, and
# the layout starts from that netlist.
CUT_OUT    = $(CURDIR)/$(BUILD)/cut/results/$(FLOW_OUT)
PNR_FROM   = $(if $(CUT),SYNTH_NETLIST_FILES=$(CUT_OUT)/1_cut.v)

pnr:
ifneq ($(CUT),)
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/cut SYNTH_BLACKBOXES="$(CUT)" $(CUT_OUT)/1_2_yosys.v
	$(PYTHON) syn/cut.py $(CUT_OUT)/1_2_yosys.v $(CUT_OUT)/1_cut.v $(CUT)
endif
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/pnr $(PNR_FROM) finish
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/pnr $(CORNER_RUN)
	grep -h -E '"($(METRICS))"' $(BUILD)/pnr/logs/$(FLOW_OUT)/5_2_route.json \
	  $(BUILD)/pnr/logs/$(FLOW_OUT)/6_report.json
	$(PYTHON) syn/pnr_report.py $(BUILD)/pnr $(UNIT)

pnr-corners:
	$(FLOW) WORK_HOME=$(abspath $(PNR_BUILD)) $(CORNER_RUN)

# One table of the finished layouts of UNITS (UNIT by default) in the flow's
# work folder PNR_BUILD, setup at the slow corner and hold at the fast one
# first. A missing report or figure fails the target, and so does a negative
# setup, hold, recovery or removal slack at either corner or a router DRC
# count above zero. make pnr ends with the same check of its layout.
UNITS     ?= $(UNIT)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(UNITS)

# Gate-level runs of the whole-design netlist of make synth, or of NETLIST.
# SIZES names the sizes it was synthesized at. GATE_SIM picks the simulator
# of gate-sim, icarus or verilator.
NETLIST   ?= $(BUILD)/synth/results/asap7/$(TOP)/base/1_2_yosys.v
GATE_SIM  ?= icarus
GATE_ENV   = KUN_GATE_NETLIST=$(abspath $(NETLIST)) KUN_GATE_SIZES="$(SIZES)" \
             KUN_GATE_SIM=$(GATE_SIM)

gate-sim:
	$(GATE_ENV) $(PYTHON) -m pytest -q dv/gate/test_gate_sim.py

gate-reset:
	$(GATE_ENV) $(PYTHON) -m pytest -q dv/gate/test_gate_reset.py

mutants-list:
	$(PYTHON) dv/mutants/run_mutants.py --list

clean:
	rm -rf $(BUILD)

# =============================================================================
# Makefile
# Lint, tests, formal, mutants, synthesis and layout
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
# module that synth takes, the whole design by default.
UNIT      ?= $(TOP)
FLOW_MAKE  = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk
FLOW       = $(FLOW_MAKE) DESIGN_NAME=$(UNIT)
FLOW_OUT   = asap7/$(UNIT)/base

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

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------

# The whole design is past 40,000 cells, so make pnr lays it out unit by unit,
# and a unit past 50,000 cells at reduced sizes or by its parts. A layout is
# named after its module, or after the module and the slice it holds, and
# the name also names its folders under build/pnr.
LAYOUTS := kun_ingress kun_signature kun_bus kun_store_buffer kun_ckpt_banks \
           kun_checkpoint kun_ckpt_restore kun_ckpt_mirror kun_shadow_array_0 \
           kun_shadow_array_24 kun_shadow_array_48 kun_shadow kun_control \
           kun_policy kun_compare kun_io kun_rollback_seq kun_dcls_top

# Per-layout settings
kun_ingress.SIZES            := SHADOW_CSRS=3
kun_ingress.FLOW_VARS        := CORE_UTILIZATION=25 SETUP_SLACK_MARGIN=50 \
                                PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"
kun_signature.FLOW_VARS      := CORE_UTILIZATION=30 LAUNCH_LATENCY=350
kun_bus.SIZES                := AXI_OUTSTANDING=2
kun_bus.FLOW_VARS            := CORE_UTILIZATION=25
kun_store_buffer.SIZES       := DEPTH=8 AXI_OUTSTANDING=2
kun_store_buffer.FLOW_VARS   := CORE_UTILIZATION=30
kun_ckpt_banks.FLOW_VARS     := CORE_UTILIZATION=30 LAUNCH_LATENCY=350
kun_checkpoint.SIZES         := SHADOW_CSRS=3
kun_checkpoint.CUT           := kun_ckpt_banks kun_ckpt_mirror kun_ckpt_restore
kun_checkpoint.FLOW_VARS     := CORE_UTILIZATION=30
kun_ckpt_restore.SIZES       := SHADOW_CSRS=3
kun_ckpt_restore.FLOW_VARS   := CORE_UTILIZATION=35
kun_ckpt_mirror.FLOW_VARS    := CORE_UTILIZATION=40
kun_shadow_array_0.SIZES     := SHADOW_CSRS=3 SLICE_BASE=0
kun_shadow_array_24.SIZES    := SHADOW_CSRS=3 SLICE_BASE=24
kun_shadow_array_48.SIZES    := SHADOW_CSRS=3 SLICE_BASE=48
kun_shadow_array.FLOW_VARS   := CORE_UTILIZATION=40
kun_shadow.CUT               := kun_shadow_array
kun_shadow.FLOW_VARS         := CORE_UTILIZATION=40
kun_control.FLOW_VARS        := CORE_UTILIZATION=30
kun_policy.FLOW_VARS         := CORE_UTILIZATION=30
kun_compare.FLOW_VARS        := CORE_UTILIZATION=25
kun_io.FLOW_VARS             := CORE_UTILIZATION=15
kun_rollback_seq.FLOW_VARS   := CORE_UTILIZATION=7
kun_dcls_top.CUT             := kun_control kun_rollback_seq kun_ingress kun_compare \
                                kun_policy kun_signature kun_shadow kun_checkpoint \
                                kun_store_buffer kun_io kun_bus
kun_dcls_top.FLOW_VARS       := CORE_UTILIZATION=10

# The table alone sets a layout. A value of these variables from the command
# line or the environment would reach every layout through the flow's own
# sub-makes, so it stops make pnr.
LAYOUT_FIXED := UNIT CUT SIZES CORE_UTILIZATION PLACE_DENSITY PLACE_PINS_ARGS LAUNCH_LATENCY \
                SETUP_SLACK_MARGIN HOLD_SLACK_MARGIN SDC_FILE SYNTH_NETLIST_FILES \
                SYNTH_BLACKBOXES FLOW_VARIANT DESIGN_NAME DESIGN_NICKNAME DESIGN_CONFIG
ifneq ($(filter pnr pnr-%,$(MAKECMDGOALS)),)
$(foreach name,$(LAYOUT_FIXED),$(if $(filter command% environment%,$(origin $(name))), \
  $(error $(name) is set per layout in the Makefile and cannot be given to make pnr)))
endif

# The shadow slices share their module and its flow variables
layout_module = $(patsubst kun_shadow_array_%,kun_shadow_array,$(1))
layout_vars   = DESIGN_NAME=$(call layout_module,$(1)) DESIGN_NICKNAME=$(1) \
                SIZES="$($(1).SIZES)" $(or $($(1).FLOW_VARS),$($(call layout_module,$(1)).FLOW_VARS))
layout_flow   = $(FLOW_MAKE) $(call layout_vars,$(1))

PNR_JOBS     ?= 1
PNR_BUILD    ?= $(BUILD)/pnr
CUT_BUILD     = $(BUILD)/cut
LAYOUT_DONE   = $(foreach layout,$(LAYOUTS),$(PNR_BUILD)/reports/asap7/$(layout)/base/6_corners.rpt)
LAYOUT_INPUTS = $(shell find rtl -type f) syn/constraint.sdc syn/cut.py
CORNER_RUN    = RUN_SCRIPT=$(CURDIR)/syn/corners.tcl RUN_LOG_NAME_STEM=6_corners run
METRICS       = detailedroute__route__drc_errors|finish__timing__(setup|hold)__(ws|tns)

.PHONY: $(addprefix pnr-,$(LAYOUTS)) $(addprefix pnr-corners-,$(LAYOUTS)) FORCE

# Layouts run one at a time unless PNR_JOBS is raised, because the detailed
# routing of the largest takes most of the 24 GB layout machine (physical
# design, section 5). Make keeps going past a failed layout, and make pnr
# fails unless every layout in LAYOUTS passes the sign-off checks.
pnr:
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(LAYOUTS)); \
	  status=$$?; \
	  $(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(LAYOUTS) && exit $$status

$(addprefix pnr-,$(LAYOUTS)): pnr-%: $(PNR_BUILD)/reports/asap7/%/base/6_corners.rpt
	grep -h -E '"($(METRICS))"' $(PNR_BUILD)/logs/asap7/$*/base/5_2_route.json \
	  $(PNR_BUILD)/logs/asap7/$*/base/6_report.json
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $*

# Settings of each layout, rewritten only when they change. The flow does not
# count its variables or syn/config.mk among its inputs, so a layout whose
# folders were made with other settings is started again from nothing.
$(PNR_BUILD)/settings/%.txt: FORCE
	mkdir -p $(@D)
	echo '$(call layout_vars,$*) CUT="$($*.CUT)" $(shell cksum < syn/config.mk)' > $@.new
	if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

# With CUT, the module is synthesized with those submodules as black boxes in
# build/cut, syn/cut.py removes their instances and makes ports of the nets
# that joined them to the remaining logic, and the layout starts from that
# netlist. The flow's final report gives each slack over both corners, so
# the finished layout is timed again at each corner alone.
$(LAYOUT_DONE): $(PNR_BUILD)/reports/asap7/%/base/6_corners.rpt: $(PNR_BUILD)/settings/%.txt \
  $(LAYOUT_INPUTS)
	cmp -s $< $(PNR_BUILD)/settings/$*.run || rm -rf \
	  $(foreach dir,results logs objects reports,$(PNR_BUILD)/$(dir)/asap7/$* $(CUT_BUILD)/$(dir)/asap7/$*)
	cp $< $(PNR_BUILD)/settings/$*.run
	$(if $($*.CUT),$(call layout_flow,$*) WORK_HOME=$(abspath $(CUT_BUILD)) \
	  SYNTH_BLACKBOXES="$($*.CUT)" $(abspath $(CUT_BUILD))/results/asap7/$*/base/1_2_yosys.v)
	$(if $($*.CUT),$(PYTHON) syn/cut.py $(CUT_BUILD)/results/asap7/$*/base/1_2_yosys.v \
	  $(CUT_BUILD)/results/asap7/$*/base/1_cut.v $($*.CUT))
	$(call layout_flow,$*) WORK_HOME=$(abspath $(PNR_BUILD)) \
	  $(if $($*.CUT),SYNTH_NETLIST_FILES=$(abspath $(CUT_BUILD))/results/asap7/$*/base/1_cut.v) finish
	$(call layout_flow,$*) WORK_HOME=$(abspath $(PNR_BUILD)) $(CORNER_RUN)

# make pnr-corners times the finished layouts again at each corner alone, and
# make pnr-report prints one table of them with the checks of make pnr.
pnr-corners:
	$(MAKE) --no-print-directory -k $(addprefix pnr-corners-,$(LAYOUTS))

$(addprefix pnr-corners-,$(LAYOUTS)): pnr-corners-%:
	$(call layout_flow,$*) WORK_HOME=$(abspath $(PNR_BUILD)) $(CORNER_RUN)

pnr-report:
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD) $(LAYOUTS)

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

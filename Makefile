# =============================================================================
# Makefile
# Lint, elaboration, tests, models and mutants
# =============================================================================

TOP        := kun_dcls_top
FILELIST   := rtl/kun_dcls.f
BUILD      := build
PYTHON     ?= python3
JOBS       ?= 4

# Lint waivers, each with its reason, live in the waiver file.
VLT_WAIVER := rtl/lint_waivers.vlt

# Every Verilator build compiles the same runtime library. ccache keeps one
# copy of each object in the build folder, so only the first build of a run
# compiles it.
export OBJCACHE   := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR := $(abspath $(BUILD))/ccache

.PHONY: ci lint elab test test-unit test-top test-rollback model formal mutants mutants-list synth pnr clean

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------

# Two stages of concurrent targets, each target's output held until it ends.
# Lint and elaboration run on one core each beside the mutant pool, and the
# unit tests fill the cores that the long top-level program runs leave idle.
# The top-level build stays out of the first stage because a mutant that
# overruns its wall-clock limit fails the run.
ci:
	$(MAKE) --no-print-directory -j -Otarget lint elab mutants
	$(MAKE) --no-print-directory -j -Otarget test-unit test-top

lint:
	verilator --lint-only -Wall --top-module $(TOP) $(VLT_WAIVER) -f $(FILELIST)
	verilator --lint-only -Wall --top-module $(TOP) -DKUN_SRAM_MACRO $(VLT_WAIVER) -f $(FILELIST) -f rtl/lib/kun_macro_models.f
	slang --top $(TOP) -f $(FILELIST)
	slang --top $(TOP) -DKUN_SRAM_MACRO -f $(FILELIST) -f rtl/lib/kun_macro_models.f

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

test: test-unit test-top

test-unit:
	$(PYTHON) -m pytest -q -n $(JOBS) --dist loadgroup dv/unit

test-top:
	$(PYTHON) -m pytest -q dv/top

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --ci --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Outside the per-landing run
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C dv/model

# Every directed mode 2 mismatch at every skew, about 80 top-level runs
test-rollback:
	KUN_ROLLBACK_ALL=1 $(PYTHON) -m pytest -q dv/top/test_rollback.py

# Each sby run fails on a counterexample, an unreached cover or an undecided
# proof. The cover runs show that the environment of each proof reaches the
# cases it is about.
formal:
	mkdir -p $(BUILD)/formal
	sby -f dv/unit/checkpoint/formal/ckpt_stack.sby -d $(BUILD)/formal/ckpt_stack prove
	sby -f dv/unit/checkpoint/formal/ckpt_stack.sby -d $(BUILD)/formal/ckpt_ghost ghost
	sby -f dv/unit/checkpoint/formal/ckpt_stack.sby -d $(BUILD)/formal/ckpt_cover cover
	sby -f dv/formal/sb_gate.sby -d $(BUILD)/formal/sb_gate gate
	sby -f dv/formal/sb_gate.sby -d $(BUILD)/formal/sb_cover cover
	sby -f dv/formal/split_carry.sby -d $(BUILD)/formal/split_carry

# The OpenROAD flow scripts are found through FLOW_HOME. UNIT picks the
# module that synth and pnr take, the whole design by default.
UNIT      ?= $(TOP)
FLOW       = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(UNIT)
FLOW_OUT   = asap7/$(UNIT)/base
METRICS    = detailedroute__route__drc_errors|finish__timing__(setup|hold)__(ws|tns)

synth:
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth CORNERS= RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=timing run
	cat $(BUILD)/synth/reports/$(FLOW_OUT)/synth_summary.txt

pnr:
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/pnr finish
	grep -h -E '"($(METRICS))"' $(BUILD)/pnr/logs/$(FLOW_OUT)/5_2_route.json \
	  $(BUILD)/pnr/logs/$(FLOW_OUT)/6_report.json

mutants-list:
	$(PYTHON) dv/mutants/run_mutants.py --list

# Single transient faults in mode 2 on every program at skews 1 to 4. The
# top-level tests run a subset of 48 of them.
.PHONY: inject
inject:
	KUN_INJECT_FULL=1 $(PYTHON) -m pytest -q dv/top/test_inject.py

clean:
	rm -rf $(BUILD)

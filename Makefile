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

.PHONY: ci lint elab test test-unit test-top model formal mutants mutants-list synth pnr clean

# -----------------------------------------------------------------------------
# Per-landing checks
# -----------------------------------------------------------------------------

ci: lint elab mutants test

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

formal:
	mkdir -p $(BUILD)/formal
	sby -f dv/unit/checkpoint/formal/ckpt_stack.sby -d $(BUILD)/formal/ckpt_stack prove
	sby -f dv/formal/sb_gate.sby -d $(BUILD)/formal/sb_gate

# The OpenROAD flow scripts are found through FLOW_HOME. PNR_TOP picks the
# module that make pnr lays out.
FLOW      = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk
PNR_TOP  ?= kun_dcls_top

synth:
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/synth CORNERS= RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=timing run
	cat $(BUILD)/synth/reports/asap7/$(TOP)/base/synth_summary.txt

pnr:
	$(FLOW) WORK_HOME=$(CURDIR)/$(BUILD)/pnr DESIGN_NAME=$(PNR_TOP) finish
	cat $(BUILD)/pnr/reports/asap7/$(PNR_TOP)/base/6_finish.rpt

mutants-list:
	$(PYTHON) dv/mutants/run_mutants.py --list

clean:
	rm -rf $(BUILD)

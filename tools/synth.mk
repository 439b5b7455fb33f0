# Synthesis at the ASAP7 slow corner, of the whole engine and of each unit.
# The Makefile calls $(SYNTH_RUN) for the engine and $(SYNTH_UNITS_RUN) for
# every folder of rtl/ as its own top. Both fail when a top misses the clock.
# SYNTH_GOAL=speed finds the shortest period of each top instead of building
# for the clock, which shows the paths that limit it, and reports below
# $(SYNTH_DIR)/speed. The clock goal reads the synthesis constraints, which
# hold back the allowance for placement and wires, so the reported slack is
# what remains beyond it; the speed goal reads the block's own.

SYNTH_DIR = $(BUILD)/syn
SYNTH_SDC = $(if $(filter speed,$(SYNTH_GOAL)),syn/vt_engine.sdc,syn/vt_engine_synth.sdc)
SYNTH_SCRIPT = tools/synth/synth.tcl
SYNTH_REPORT = python3 tools/synth/report.py
SYNTH_THREADS = $(JOBS)
SYNTH_GOAL ?= clock
SYNTH_EFFORT ?= high
SYNTH_UNIT_EFFORT ?= medium
SYNTH_VERSION = gatesyn --version
SYNTH_OUT = $(SYNTH_DIR)$(if $(filter speed,$(SYNTH_GOAL)),/speed)

SYNTH_UNITS = $(filter-out common vt_an_common vt_engine,$(patsubst rtl/%/,%,$(wildcard rtl/*/)))

# Units built on the analyzer's shared pipeline parts
SYNTH_AN_UNITS = vt_seq_an vt_lat

# Unit sources: packages first, then the shared modules, then the unit
synth_unit_files = rtl/common/vt_pkg.sv \
  $(filter-out rtl/common/vt_pkg.sv,$(wildcard rtl/common/*_pkg.sv)) \
  $(filter-out %_pkg.sv,$(wildcard rtl/common/*.sv)) \
  $(if $(filter $(1),$(SYNTH_AN_UNITS)),$(wildcard rtl/vt_an_common/*_pkg.sv) \
    $(filter-out %_pkg.sv,$(wildcard rtl/vt_an_common/*.sv))) \
  $(wildcard rtl/$(1)/*_pkg.sv) \
  $(filter-out %_pkg.sv,$(wildcard rtl/$(1)/*.sv))

# One run: top, folder, effort, sources. The exit status is kept beside the
# reports, so that every unit runs and the target still fails at the end.
synth_one = mkdir -p $(2) && rm -f $(2)/status $(2)/summary.txt && \
  { test -n "$$FLOW_HOME" || { echo "synthesis: FLOW_HOME is not set" > $(2)/synth.log; false; }; } && \
  gatesyn $(SYNTH_SCRIPT) $(1) $(2) $(SYNTH_THREADS) $(SYNTH_SDC) $(SYNTH_GOAL) $(3) $(4) > $(2)/synth.log 2>&1; \
  echo $$? > $(2)/status

define SYNTH_RUN
@$(SYNTH_VERSION)
@$(call synth_one,$(TOP),$(SYNTH_OUT)/$(TOP),$(SYNTH_EFFORT),-f $(RTL_F))
@$(SYNTH_REPORT) $(SYNTH_OUT)/timing.txt $(SYNTH_OUT)/$(TOP)
@test "$$(cat $(SYNTH_OUT)/$(TOP)/status)" = 0 || { echo "synth: FAILED"; exit 1; }
@echo "synth: passed"
endef

define SYNTH_UNITS_RUN
@$(SYNTH_VERSION)
@$(foreach unit,$(SYNTH_UNITS),echo "synthesize $(unit)"; \
  $(call synth_one,$(unit),$(SYNTH_OUT)/units/$(unit),$(SYNTH_UNIT_EFFORT),$(call synth_unit_files,$(unit)));)
@$(SYNTH_REPORT) $(SYNTH_OUT)/units.txt $(addprefix $(SYNTH_OUT)/units/,$(SYNTH_UNITS))
@failed=""; for unit in $(SYNTH_UNITS); do \
  test "$$(cat $(SYNTH_OUT)/units/$$unit/status)" = 0 || failed="$$failed $$unit"; done; \
  if [ -n "$$failed" ]; then echo "synth_units: FAILED:$$failed"; exit 1; fi; \
  echo "synth_units: passed"
endef

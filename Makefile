# Vetch-TGA port engine: lint, elaboration check and tests.

TOP := vt_engine
RTL_F := rtl/vt_engine.f
BUILD ?= build
NPROC := $(shell nproc)
JOBS ?= $(NPROC)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

# Unit testbenches have a folder each. A selection runs cases of another
# unit's testbench with its plusargs and shares that testbench's build.
UNIT_BENCHES := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/*.f)))))
UNIT_SELECT := dv/unit/selections.list
UNIT_SELECTIONS := $(shell test -f $(UNIT_SELECT) && awk '!/^[[:space:]]*(\#|$$)/ {print $$1 ":" $$2}' $(UNIT_SELECT))
UNIT_NAMES := $(UNIT_BENCHES) $(foreach pair,$(UNIT_SELECTIONS),$(firstword $(subst :, ,$(pair))))
unit_bench = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(UNIT_SELECTIONS))),$(1))
unit_args = $$(awk -v n=$(1) '$$1 == n {for (i = 3; i <= NF; i++) printf "%s ", $$i}' $(UNIT_SELECT))
# Top-level runs of make test, and the further seeds and variants that only
# make regress adds. A run's plusargs are looked up in both lists.
TOP_LIST := dv/tests/tests.list
REGRESS_LIST := dv/tests/regress.list
list_runs = $(shell test -f $(1) && awk '!/^[[:space:]]*(\#|$$)/ {print $$1 "." $$2}' $(1))
TOP_TESTS := $(call list_runs,$(TOP_LIST))
REGRESS_TESTS := $(call list_runs,$(REGRESS_LIST))
KNOWN_FAIL := $(shell test -f dv/tests/known_failures.list && awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' dv/tests/known_failures.list)
TOP_C := $(wildcard dv/tb/*.c)

# Unit testbenches whose faults can depend on the seed also run on seeds 2 and 3.
# Those of the scheduler take about 1,000 s of CPU on them, so they run only in
# make regress.
UNIT_SEEDS := abs_search tod tx_enc
UNIT_SEEDS_REGRESS := sched sched_pick
seed_runs = $(foreach unit,$(1),unit_$(unit).2 unit_$(unit).3)
UNIT_RUNS := $(addprefix unit_,$(UNIT_NAMES)) $(call seed_runs,$(UNIT_SEEDS))

PCAP_TEST := all_streams.1 fbld_streams.1 fbld_streams.2 sched_mixed.1 \
  mix_traffic.1 mix_traffic.2 mix_traffic.3 mix_traffic.4 mix_traffic.5 mix_traffic.6 \
  l4_stacks.1 dr_c1_long_end.1 line_rate.7
REGRESS_PCAP := sched_mixed.2
# The RAM wrappers mapped to the PDK's macros, with behavioural macro models.
MACRO_MODELS := dv/unit/ram_macros/asap7_ram_models.sv
MACRO_BUILD := +define+VT_ASAP7_MACROS $(MACRO_MODELS)
# Runs start longest first by the CPU seconds of the last run, so that make -j
# ends on short runs.
RUN_SECONDS := dv/tests/run_seconds.list
RUNS := $(UNIT_RUNS) $(addprefix top_,$(TOP_TESTS)) $(addprefix pcap_,$(PCAP_TEST)) templates
RESULTS := $(addprefix $(BUILD)/results/,$(shell dv/bin/longest_first $(RUN_SECONDS) $(RUNS)))
REGRESS_RUNS := $(RUNS) $(call seed_runs,$(UNIT_SEEDS_REGRESS)) $(addprefix top_,$(REGRESS_TESTS)) \
  $(addprefix pcap_,$(REGRESS_PCAP))
REGRESS_RESULTS = $(addprefix $(BUILD)/results/,$(shell dv/bin/longest_first $(RUN_SECONDS) $(REGRESS_RUNS)))

CHECKS := lint elab coverage_build formal mutants test coverage
TIMES := $(BUILD)/times.txt
# Jobs of a check's own make, or none where it shares the slots of make all.
# Scripts that run their tasks side by side run one at a time there, in the
# slot of their check.
SHARED = $(filter --jobserver%,$(MAKEFLAGS))
PAR = $(if $(SHARED),,-j$(JOBS))
CHECK_JOBS = $(if $(SHARED),1,$(JOBS))

.PHONY: all clean tests_run regress regress_check synth synth_units pnr coverage_run run_seconds \
  $(CHECKS) $(CHECKS:%=%_check) $(CHECKS:%=all_%)

# Every check runs even when another fails, and the table of their wall and
# CPU seconds closes the run. All checks share make's JOBS slots: each holds
# one, and the test runs and the coverage builds and runs take the slots that
# are free, so no core idles while work waits and no two jobs share a core.
# Checks start in the order of CHECKS, so the proofs and mutation rows start
# early enough not to end last.
all:
	@rm -f $(TIMES)
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=recurse $(CHECKS:%=all_%); \
	  dv/bin/time_table $(TIMES) $(NPROC) $(JOBS) $(CHECKS)

$(CHECKS:%=all_%): all_%:
	-@dv/bin/timed $(TIMES) $* $(MAKE) --no-print-directory $*_check

all_coverage: all_coverage_build

$(CHECKS):
	@dv/bin/timed $(TIMES) $@ $(MAKE) --no-print-directory $@_check

# LINT
lint_check:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)
	slang --top $(TOP) -f $(RTL_F)

# ELABORATION CHECK
# The build with macros still warns on the unknown-value checks of the macro
# models. They are simulation models read as trusted, and their checks are
# meant to see the unknown read data that they drive themselves. With the
# macro models the check also warns that an x may reach two-state logic in the
# analyzers' update stages: the x is a model's read data in a cycle without a
# read, which reaches only bubble ops that are never written back or answered.
elab_check:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CHECK) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; cat $(BUILD)/elab/elab.log; \
	  if [ $$rc -ne 0 ] || grep -q '^ERROR' $(BUILD)/elab/elab.log; then echo "elab: FAILED"; exit 1; fi; \
	  echo "elab: passed"
	$(ELAB_CHECK_MACROS) > $(BUILD)/elab/elab_macros.log 2>&1; rc=$$?; cat $(BUILD)/elab/elab_macros.log; \
	  if [ $$rc -ne 0 ] || grep -q '^ERROR' $(BUILD)/elab/elab_macros.log; then echo "elab with macros: FAILED"; exit 1; fi; \
	  echo "elab with macros: passed"

# TESTS
test_check:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k $(PAR) tests_run || true
	@dv/bin/summarize $(BUILD)/results "$(KNOWN_FAIL)" $(RESULTS)

tests_run: $(RESULTS)

# Every seed and variant of every test, run before each release.
regress:
	@dv/bin/timed $(TIMES) $@ $(MAKE) --no-print-directory regress_check

regress_check:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k $(PAR) $(REGRESS_RESULTS) || true
	@dv/bin/summarize $(BUILD)/results "$(KNOWN_FAIL)" $(REGRESS_RESULTS)

# A unit run without a seed in its name runs seed 1.
$(BUILD)/results/unit_%:
	@mkdir -p $(BUILD)/results $(BUILD)/logs $(BUILD)/run/unit_$*
	@echo "run unit_$*"
	@bench=$(call unit_bench,$(basename $*)); seed=$(or $(patsubst .%,%,$(suffix $*)),1); \
	  dv/bin/run_test $@ $(BUILD)/logs/unit_$*.log \
	    $(SIM) -f dv/unit/$$bench/$$bench.f $$(ls dv/unit/$$bench/*.c 2> /dev/null) $(SIM_DPI_LIBS) \
	    $(SIM_TOP) tb_$$bench $(SIM_SEED) $$seed +OUTDIR=$(BUILD)/run/unit_$* $(call unit_args,$(basename $*))

$(BUILD)/results/top_%:
	@mkdir -p $(BUILD)/results $(BUILD)/logs $(BUILD)/run/top_$*
	@echo "run top_$*"
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); \
	  args=$$(awk -v n=$$name -v s=$$seed '$$1==n && $$2==s {for (i = 3; i <= NF; i++) printf "%s ", $$i}' $(TOP_LIST) $(REGRESS_LIST)); \
	  init=""; case " $$args " in *" +RANDOM_INIT "*) init="$(call SIM_RANDOM_INIT,$$seed,$(TOP))";; esac; \
	  case " $$args " in *" +MACROS "*) init="$$init $(MACRO_BUILD)";; esac; \
	  dv/bin/run_test $@ $(BUILD)/logs/top_$*.log \
	    $(SIM) -f dv/tb/tb_top.f $(TOP_C) $(SIM_DPI_LIBS) $(SIM_TOP) tb_top $(SIM_SEED) $$seed $$init \
	    +TEST=$$name +OUTDIR=$(BUILD)/run/top_$* $$args

# Frames of one top-level test written to pcap and dissected by tshark.
$(BUILD)/results/pcap_%: $(BUILD)/results/top_%
	@echo "run pcap_$*"
	@dv/bin/run_test $@ $(BUILD)/logs/pcap_$*.log \
	  python3 dv/scripts/pcap_check.py $(BUILD)/run/top_$*/$(basename $*).pcap \
	  $(BUILD)/run/top_$*/$(basename $*).list dv/tests/cases/templates.txt

# The committed templates match their generator.
$(BUILD)/results/templates:
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@echo "run templates"
	@dv/bin/run_test $@ $(BUILD)/logs/templates.log dv/bin/check_templates $(BUILD)/run/templates

# FORMAL
# SymbiYosys proofs at small sizes from dv/formal, run in parallel.
formal_check:
	dv/formal/run_formal $(BUILD)/formal $(CHECK_JOBS)

# COVERAGE
# Line and branch coverage of rtl/ and the test plan's cover points, from the
# same testbenches built by Verilator once per testbench. The DPI code links
# in as it does for the simulator.
COV := $(BUILD)/coverage
COV_LIST := dv/coverage/tests.list
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_KNOWN_FAIL := $(shell test -f dv/coverage/known_failures.list && awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' dv/coverage/known_failures.list)
COV_UNIT_LIST := dv/coverage/units.list
COV_TOP_TESTS := $(shell test -f $(COV_LIST) && awk '!/^[[:space:]]*(\#|$$)/ {print $$1 "." $$2}' $(COV_LIST))
COV_UNITS := $(shell test -f $(COV_UNIT_LIST) && awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' $(COV_UNIT_LIST))
COV_BENCHES := $(sort $(foreach unit,$(COV_UNITS),$(call unit_bench,$(unit))))
COV_RTL := $(shell find rtl -type f)
COV_RESULTS := $(addprefix $(COV)/results/,$(shell dv/bin/longest_first $(RUN_SECONDS) \
  $(addprefix unit_,$(COV_UNITS)) $(addprefix top_,$(COV_TOP_TESTS))))
# The C++ of the per-cycle code is compiled at -O1. The code that runs once at
# start (constructors, coverage set-up, the first settle) is left unoptimized,
# because in the top-level build it is large and its -O1 compile took minutes.
# So are the files that hold only a testbench's initial processes (most of the
# analyzer testbench), which took 1 % of its run. Verilator writes the C++ and
# its makefile, and the compile runs as a sub-make, so that its jobs take
# make's free slots like the runs do. Verilator keeps the files whose text is
# unchanged, so a testbench that does not read the changed RTL is not compiled
# again, and its binary is only touched.
# Verilator joins its small C++ files into 6 larger ones. Each compile reads
# the precompiled header of the whole model first, which took over a second
# for each of the 200 files of the top level.
VERILATOR_COV := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -O1 --output-groups 6 --x-assign fast --x-initial fast -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
  -LDFLAGS -lz
COV_CXX := OPT_FAST=-O1
COV_MODEL := $(abspath dv/coverage/model.mk)

# Verilator's run-time library is the same for every testbench, so it is
# compiled once from the makefile of an empty model built with the same
# options, and each testbench links the archive in place of its own copy.
COV_RUNTIME := verilated verilated_cov verilated_covergroup verilated_dpi verilated_random \
  verilated_threads verilated_timing
COV_RUNTIME_LIB := $(COV)/runtime/libverilated.a
COV_LINK := VM_GLOBAL_FAST= USER_LDLIBS=$(abspath $(COV_RUNTIME_LIB))

# A run is repeated when its testbench is rebuilt or when it did not pass. A
# passed run keeps its time file, so that a second call still sums every run.
coverage_check:
	@for result in $(filter-out %.time,$(wildcard $(COV)/results/*)); do \
	  grep -qx pass $$result || rm -f $$result $$result.time; done
	@$(MAKE) --no-print-directory -k $(PAR) coverage_run || true
	@dv/bin/summarize $(COV)/results "$(COV_KNOWN_FAIL)" $(COV_RESULTS); runs=$$?; \
	  dv/bin/coverage_report $(COV) $(COV_EXCLUDE) $(COV_RESULTS:$(COV)/results/%=$(COV)/dat/%.dat) && \
	  [ $$runs -eq 0 ] || { echo "coverage: FAILED"; exit 1; }

coverage_run: $(COV_RESULTS)

# Every coverage testbench, built ahead of the runs by make all.
coverage_build_check:
	@$(MAKE) --no-print-directory -k $(PAR) $(COV)/top/Vtb_top \
	  $(addprefix $(COV)/unit_,$(addsuffix /Vtb,$(COV_BENCHES)))

$(COV_RUNTIME_LIB):
	@mkdir -p $(COV)/runtime
	@echo "build coverage runtime"
	@printf 'module cov_runtime;\n  initial #1 $$finish;\nendmodule\n' > $(COV)/runtime/cov_runtime.sv
	@{ $(VERILATOR_COV) --top-module cov_runtime -Mdir $(COV)/runtime $(COV)/runtime/cov_runtime.sv && \
	  $(MAKE) --no-print-directory -C $(COV)/runtime -f Vcov_runtime.mk $(COV_CXX) \
	    VM_GLOBAL_FAST="$(COV_RUNTIME)" $(COV_RUNTIME:%=%.o) && \
	  rm -f $@ && $(AR) rcs $@ $(COV_RUNTIME:%=$(COV)/runtime/%.o); } \
	  > $(COV)/runtime/build.log 2>&1 || { tail -40 $(COV)/runtime/build.log; exit 1; }

$(COV)/top/Vtb_top: $(COV_RTL) $(wildcard dv/tb/*) | $(COV_RUNTIME_LIB)
	@mkdir -p $(COV)/top
	@echo "build coverage top"
	@{ $(VERILATOR_COV) --top-module tb_top -Mdir $(COV)/top -f dv/tb/tb_top.f $(TOP_C) && \
	  $(MAKE) --no-print-directory -C $(COV)/top -f $(COV_MODEL) MODEL=Vtb_top $(COV_CXX) $(COV_LINK); } \
	  > $(COV)/top/build.log 2>&1 || { tail -40 $(COV)/top/build.log; exit 1; }
	@touch $@

$(COV)/unit_%/Vtb: $(COV_RTL) $(wildcard dv/unit/*/*) | $(COV_RUNTIME_LIB)
	@mkdir -p $(COV)/unit_$*
	@echo "build coverage unit_$*"
	@{ $(VERILATOR_COV) --top-module tb_$* -Mdir $(COV)/unit_$* -o Vtb \
	  -f dv/unit/$*/$*.f $(wildcard dv/unit/$*/*.c) && \
	  $(MAKE) --no-print-directory -C $(COV)/unit_$* -f $(COV_MODEL) MODEL=Vtb_$* $(COV_CXX) $(COV_LINK); } \
	  > $(COV)/unit_$*/build.log 2>&1 || { tail -40 $(COV)/unit_$*/build.log; exit 1; }
	@touch $@

.SECONDEXPANSION:
$(COV)/results/unit_%: $(COV)/unit_$$(call unit_bench,$$*)/Vtb
	@mkdir -p $(COV)/results $(COV)/logs $(COV)/dat $(COV)/run/unit_$*
	@echo "run coverage unit_$*"
	@dv/bin/run_test $@ $(COV)/logs/unit_$*.log $< +verilator+seed+1 \
	  +verilator+coverage+file+$(COV)/dat/unit_$*.dat +OUTDIR=$(COV)/run/unit_$* $(call unit_args,$*)

$(COV)/results/top_%: $(COV)/top/Vtb_top
	@mkdir -p $(COV)/results $(COV)/logs $(COV)/dat $(COV)/run/top_$*
	@echo "run coverage top_$*"
	@name=$(basename $*); seed=$(patsubst .%,%,$(suffix $*)); \
	  args=$$(awk -v n=$$name -v s=$$seed '$$1==n && $$2==s {for (i = 3; i <= NF; i++) printf "%s ", $$i}' $(COV_LIST)); \
	  dv/bin/run_test $@ $(COV)/logs/top_$*.log $(COV)/top/Vtb_top +verilator+seed+$$seed \
	    +verilator+coverage+file+$(COV)/dat/top_$*.dat +TEST=$$name +OUTDIR=$(COV)/run/top_$* $$args

# MUTANTS
# Deliberate test bugs from dv/mutants/table.tsv, each applied to a copy of the project.
MUTANT_TABLE := dv/mutants/table.tsv

# Rows that survive because the change has no effect are proved equivalent here.
# Row 24 is proved with every register cut, which needs no induction.
MUTANT_PROOF_ROWS := 16 18 27 44
MUTANT_CUT_ROWS := 24

mutants_check:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no table $(MUTANT_TABLE)"; exit 1; }
	dv/mutants/proofs/regs_read_order $(BUILD)/proofs/regs_read_order
	dv/mutants/proofs/pstat_reset_clear $(BUILD)/proofs/pstat_reset_clear
	dv/mutants/proofs/fbld_late_pair $(BUILD)/proofs/fbld_late_pair
	dv/mutants/proofs/rx_dec_delin.sh
	dv/mutants/proofs/equiv $(MUTANT_PROOF_ROWS)
	@mkdir -p $(BUILD)/proofs
	@dv/mutants/proofs/cut_equiv $(MUTANT_CUT_ROWS) > $(BUILD)/proofs/cut_equiv.log 2>&1 & proof=$$!; \
	  $(if $(SHARED),wait $$proof; cut=$$?;) \
	  dv/bin/run_mutants $(MUTANT_TABLE) $(BUILD)/mutants $(CHECK_JOBS); rows=$$?; \
	  $(if $(SHARED),,wait $$proof; cut=$$?;) cat $(BUILD)/proofs/cut_equiv.log; \
	  [ $$rows -eq 0 ] && [ $$cut -eq 0 ] || { echo "mutants: FAILED"; exit 1; }

# SYNTHESIS
# Outside the per-landing checks: the engine, and each unit as its own top.
synth:
	$(SYNTH_RUN)

synth_units:
	$(SYNTH_UNITS_RUN)

# LAYOUT
# Outside the per-landing checks: each unit placed and routed alone, its
# routed netlist checked against its RTL, and one row of figures a unit.
pnr:
	$(PNR_RUN)

# Refresh the start order with the figures of the runs in $(BUILD)/results.
run_seconds:
	dv/bin/run_seconds $(BUILD)/results $(RUN_SECONDS) > $(RUN_SECONDS).new && mv $(RUN_SECONDS).new $(RUN_SECONDS)

clean:
	rm -rf $(BUILD)

# Build, check and implementation targets of Klatovy-LDPC (tool command lines: tools/tools.mk)
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

TOP := klatovy_ldpc
TOP_FILES := rtl/klatovy_ldpc.f
MACRO_MODELS := rtl/ram_models.f
SDC := syn/klatovy_ldpc.sdc
BUILD := build

include syn/macros.mk
include tools/tools.mk

PYTEST := python3 -m pytest
# the slowest tests of each run, to see where the time of CI goes
PYTEST_DURATIONS := --durations=20
TESTS ?= dv
VERILATOR_LINT := verilator --lint-only -Wall lint/verilator.vlt --top-module $(TOP)
SLANG_LINT := slang --top $(TOP) --quiet

.PHONY: help lint test test-slow elab coverage formal mutants synth pnr pnr-equiv pnr-report accuracy ci versions gate-sim gate-sim-rtl gate-reset

help:
	@echo "make lint | test | test-slow | elab | ci | coverage | formal | mutants | synth | synth-ecn | equiv-ecn | pnr | pnr-equiv | pnr-report | gate-sim | gate-sim-rtl | gate-reset | accuracy | versions"

# Lint of the shipped build, with flops and with macro models
lint:
	$(VERILATOR_LINT) -f $(TOP_FILES)
	$(VERILATOR_LINT) -DKL_ASAP7_MACROS -f $(TOP_FILES) -f $(MACRO_MODELS)
	$(SLANG_LINT) -f $(TOP_FILES)
	$(SLANG_LINT) -DKL_ASAP7_MACROS -f $(TOP_FILES) -f $(MACRO_MODELS)
	@echo "lint: clean"

# Testbenches run in parallel, one per core, and write below BUILD
PYTEST_JOBS ?= $(shell nproc)
test test-slow coverage: export KL_BUILD_DIR := $(abspath $(BUILD))

# make ci runs each test once, in the target that dv/ci_targets.txt gives it
CI_SPLIT ?=
ci: CI_SPLIT := 1
CI_TARGET = $(if $(CI_SPLIT),--ci-target=$@)

TEST_START := $(BUILD)/test.start
test:
	mkdir -p $(BUILD)
	touch $(TEST_START)
	$(PYTEST) $(PYTEST_DURATIONS) -n $(PYTEST_JOBS) -m "not slow and not verilator" $(CI_TARGET) $(TESTS)

# The long tests: the 200-frame acceptance run, the throughput run, the rest of the top level,
# and the unit testbenches that have a run forced onto Verilator
test-slow:
	$(PYTEST) -n $(PYTEST_JOBS) -m "slow or verilator" $(TESTS)

elab:
	$(ELAB_CMD)
	@echo "elab: no latches, loops, undriven or multiply driven nets"

ci: lint test elab coverage formal mutants

# Line and branch coverage: the suite again on Verilator (under make ci only the tests
# that dv/ci_targets.txt gives it), merged into one report of the RTL, then the top-level
# cover points of both targets' runs
COVERAGE_MIN := 90
COVERAGE_DIR := $(BUILD)/coverage

# Under the split, make test ran its share of the top level just before, so its cover
# files count from make test's start stamp. Older files of the build folder never count.
COVER_START = $(if $(CI_SPLIT),$(TEST_START),$(COVERAGE_DIR)/start)
coverage:
	@command -v lcov > /dev/null || { echo "coverage: lcov is not installed"; exit 1; }
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	touch $(COVERAGE_DIR)/start
	KL_SIM=verilator $(PYTEST) $(PYTEST_DURATIONS) -n $(PYTEST_JOBS) -m "not slow and not verilator" $(CI_TARGET) $(TESTS)
	files=$$(find $(BUILD) -name coverage.dat -newer $(COVERAGE_DIR)/start); \
	if [ -z "$$files" ]; then echo "coverage: no coverage data was written"; exit 1; fi; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files
	verilator_coverage --write-info $(COVERAGE_DIR)/all.info $(COVERAGE_DIR)/merged.dat
	lcov --quiet --extract $(COVERAGE_DIR)/all.info '$(CURDIR)/rtl/*' --rc branch_coverage=1 \
	  --output-file $(COVERAGE_DIR)/rtl.info
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat > /dev/null
	lcov --summary $(COVERAGE_DIR)/rtl.info --rc branch_coverage=1 2>&1 | tee $(COVERAGE_DIR)/summary.txt
	@lines=$$(sed -n 's/^ *lines\.*: *\([0-9.]*\)%.*/\1/p' $(COVERAGE_DIR)/summary.txt); \
	branches=$$(sed -n 's/^ *branches\.*: *\([0-9.]*\)%.*/\1/p' $(COVERAGE_DIR)/summary.txt); \
	if [ -z "$$lines" ] || [ -z "$$branches" ]; then echo "coverage: summary not understood"; exit 1; fi; \
	echo "coverage: RTL lines $$lines %, branches $$branches %, minimum $(COVERAGE_MIN) %"; \
	awk -v l=$$lines -v b=$$branches -v m=$(COVERAGE_MIN) 'BEGIN { exit !(l >= m && b >= m) }' \
	  || { echo "coverage: below $(COVERAGE_MIN) %"; exit 1; }
	python3 dv/top/cover_report.py --since $(COVER_START) $(BUILD)/top | tee $(COVERAGE_DIR)/cover_points.txt

# Every proof job in parallel, one per core; a job passes only on SymbiYosys's own PASS
FORMAL_JOBS := $(wildcard formal/*.sby)
FORMAL_NAMES := $(basename $(notdir $(FORMAL_JOBS)))
FORMAL_PARALLEL ?= $(shell nproc)
formal:
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "formal: no proofs written yet (formal/*.sby)"; exit 1; fi
	@rm -rf $(BUILD)/formal
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_NAMES) | xargs -P $(FORMAL_PARALLEL) -I JOB bash -c \
	  'if TMPDIR=/tmp sby -f -d $(BUILD)/formal/JOB formal/JOB.sby > $(BUILD)/formal/JOB.log 2>&1 \
	      && grep -q "DONE (PASS" $(BUILD)/formal/JOB.log; \
	   then echo PASS > $(BUILD)/formal/JOB.result; \
	     echo "formal: JOB PASS, $$(grep "Elapsed clock time" $(BUILD)/formal/JOB.log | tail -1 | sed "s/.*(//; s/).*//") s wall, $$(grep "Elapsed process time" $(BUILD)/formal/JOB.log | tail -1 | sed "s/.*(//; s/).*//") s process time"; \
	   else echo FAIL > $(BUILD)/formal/JOB.result; echo "formal: JOB FAIL, see $(BUILD)/formal/JOB.log"; fi'
	@passed=$$(cat $(BUILD)/formal/*.result 2>/dev/null | grep -cx PASS || true); \
	failed=$$(( $(words $(FORMAL_NAMES)) - passed )); \
	process=$$(cat $(BUILD)/formal/*.log | grep "summary: Elapsed process time" | sed "s/.*(//; s/).*//" | awk '{ s += $$1 } END { print s + 0 }'); \
	echo "formal: $$passed passed, $$failed failed, $$process s process time"; \
	test $$failed -eq 0

# Every row of dv/mutants/mutants.csv, one test per core; a survivor, an error or a time-out fails
MUTANTS_SCRIPT := dv/mutants/run.py
MUTANTS_PARALLEL ?= $(shell nproc)
mutants:
	python3 $(MUTANTS_SCRIPT) --ci --jobs $(MUTANTS_PARALLEL) --out $(BUILD)/mutants

# Synthesis at the slow corner; the whole top maps its large arrays onto macros
synth: SYN_TOP := $(TOP)
synth: SYN_SOURCES := $(TOP_FILES)
synth: SYN_DEFINES := KL_ASAP7_MACROS
synth: SYN_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
synth: SYN_OUT := $(BUILD)/synth/$(TOP)
synth:
	@if [ -z "$(FLOW_HOME)" ]; then echo "$@: FLOW_HOME is not set"; exit 1; fi
	mkdir -p $(SYN_OUT)
	$(SYNTH_CMD) 2>&1 | tee $(SYN_OUT)/synth.log

# One unit alone, such as make synth-ecn: rtl/kl_ecn.f if there is one, the layer list for
# the layer units, else kl_pkg and rtl/kl_ecn.sv
unit_list = $(firstword $(wildcard rtl/kl_$(1).f) $(if $(filter layer_%,$(1)),rtl/kl_layer.f))
unit_sources = $(if $(call unit_list,$(1)),$(call unit_list,$(1)),rtl/kl_pkg.sv rtl/kl_$(1).sv)

synth-%: SYN_TOP = kl_$*
synth-%: SYN_SOURCES = $(call unit_sources,$*)
synth-%: SYN_DEFINES := KL_ASAP7_MACROS
synth-%: SYN_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
synth-%: SYN_OUT = $(BUILD)/synth/kl_$*
synth-%:
	@if [ -z "$(FLOW_HOME)" ]; then echo "$@: FLOW_HOME is not set"; exit 1; fi
	@if [ ! -f rtl/kl_$*.sv ]; then echo "synth-$*: rtl/kl_$*.sv is missing"; exit 1; fi
	mkdir -p $(SYN_OUT)
	$(SYNTH_CMD) 2>&1 | tee $(SYN_OUT)/synth.log

# Equivalence of a unit's netlist to its RTL, such as make equiv-ecn after make synth-ecn
equiv-%: SYN_TOP = kl_$*
equiv-%: SYN_SOURCES = $(call unit_sources,$*)
equiv-%: SYN_DEFINES := KL_ASAP7_MACROS
equiv-%: SYN_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
equiv-%: SYN_OUT = $(BUILD)/synth/kl_$*
equiv-%:
	mkdir -p $(SYN_OUT)
	$(EQUIV_CMD) 2>&1 | tee $(SYN_OUT)/equiv.log

# Layout of the synthesized top, or of a unit with PNR_UNIT=ecn
PNR_UNIT ?=
PNR_TOP = $(if $(PNR_UNIT),kl_$(PNR_UNIT),$(TOP))
PNR_NETLIST = $(CURDIR)/$(BUILD)/synth/$(PNR_TOP)/$(PNR_TOP).v
PNR_OUT = $(CURDIR)/$(BUILD)/pnr/$(PNR_TOP)
PNR_INPUTS = $(if $(PNR_UNIT),$(call unit_sources,$(PNR_UNIT)),$(TOP_FILES)) $(SDC) $(wildcard syn/*.mk syn/*.tcl)
pnr:
	@if [ -z "$(FLOW_HOME)" ]; then echo "$@: FLOW_HOME is not set"; exit 1; fi
	$(MAKE) $(if $(PNR_UNIT),synth-$(PNR_UNIT),synth)
	rm -rf $(PNR_OUT)
	mkdir -p $(PNR_OUT)
	python3 tools/layout_report.py --record $(PNR_OUT)/inputs.json --unit $(PNR_TOP) --inputs $(PNR_INPUTS)
	$(PNR_CMD) 2>&1 | tee $(PNR_OUT)/flow.log

# Equivalence of the routed netlist to its RTL, after make pnr with the same PNR_UNIT
PNR_RESULTS = $(PNR_OUT)/results/asap7/$(PNR_TOP)/base
pnr-equiv: SYN_TOP = $(PNR_TOP)
pnr-equiv: SYN_SOURCES = $(if $(PNR_UNIT),$(call unit_sources,$(PNR_UNIT)),$(TOP_FILES))
pnr-equiv: SYN_DEFINES := KL_ASAP7_MACROS
pnr-equiv: SYN_MACRO_LIBS = $(ASAP7_MACRO_LIBS)
pnr-equiv: SYN_OUT = $(BUILD)/pnr/$(PNR_TOP)/equiv
pnr-equiv:
	@if [ ! -f $(PNR_RESULTS)/6_final.v ]; then echo "$@: no routed netlist of $(PNR_TOP), run make pnr first"; exit 1; fi
	rm -rf $(SYN_OUT)
	mkdir -p $(SYN_OUT)
	cp $(PNR_RESULTS)/6_final.v $(SYN_OUT)/$(PNR_TOP).v
	cp -r $(BUILD)/synth/$(PNR_TOP)/stages $(SYN_OUT)/stages
	$(EQUIV_CMD) 2>&1 | tee $(SYN_OUT)/equiv.log

# Figures of every unit laid out; a unit in the list without a layout or a check is an error
PNR_REPORT_UNITS ?= ecn perm intrinsic regs enc unload jobq ratematch dma cnp_proc cnp_sched tems tems_sched \
  vnu_msg vnu_dec layer_front layer_back layer_mem layer_sched layer_jobs layer_out layer_syn hist
PNR_REPORT_ARGS ?=
pnr-report:
	python3 tools/layout_report.py --build $(BUILD) --units $(PNR_REPORT_UNITS) $(PNR_REPORT_ARGS)

# Gate-level runs of the synthesized top, which is synthesized again when an RTL file is newer
GATE_NETLIST := $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_RTL := $(wildcard rtl/*.sv) $(TOP_FILES)
GATE_TIMEOUT_S ?= 14400

# A release-1.0 code, a weight-3 one, a T-EMS one and the release-1.0 code from symbol costs
# (costs:NAME), each decoded in a simulation of its own. GATE_JOBS runs that many side by side,
# at about 5 GB each on the netlist.
KL_GATE_CODES ?= n192_r12 w3_n192_r12 t_n384_r56_w3 costs:n192_r12
GATE_JOBS ?= 1
GATE_SIM_ENV = KL_BUILD_DIR=$(abspath $(BUILD)) KL_GATE_TIMEOUT_S=$(GATE_TIMEOUT_S) KL_GATE_CODES="$(KL_GATE_CODES)"

$(GATE_NETLIST): $(GATE_RTL)
	$(MAKE) synth

# Short decodes (KL_GATE_FRAMES frames of each code, default 1), recorded on the RTL by the
# top-level testbench and replayed on the netlist by a plain testbench
gate-sim: $(GATE_NETLIST)
	$(GATE_SIM_ENV) KL_GATE_REPLAY_ON=netlist $(PYTEST) -n $(GATE_JOBS) dv/gate/gate_sim.py

# The same decodes replayed on the RTL, which tries the recording and the check without a netlist
gate-sim-rtl:
	$(GATE_SIM_ENV) KL_GATE_REPLAY_ON=rtl $(PYTEST) -n $(GATE_JOBS) dv/gate/gate_sim.py

# Reset from X: every control output known from the release on
gate-reset: $(GATE_NETLIST)
	@if [ -z "$(FLOW_HOME)" ]; then echo "$@: FLOW_HOME is not set"; exit 1; fi
	rm -rf $(BUILD)/gate/reset
	mkdir -p $(BUILD)/gate/reset
	timeout $(GATE_TIMEOUT_S) $(GATE_RESET_CMD) 2>&1 | tee $(BUILD)/gate/reset/sim.log
	@if ! grep -q "^gate reset: .* no failures" $(BUILD)/gate/reset/sim.log; then \
	  echo "$@: the testbench did not report a clean run"; exit 1; fi

ACCURACY_ARGS ?=
accuracy:
	@if [ ! -f dv/model/accuracy.py ]; then echo "accuracy: dv/model/accuracy.py is missing"; exit 1; fi
	python3 dv/model/accuracy.py --out $(BUILD)/accuracy $(ACCURACY_ARGS)
	python3 dv/model/harq_study.py

versions:
	@$(TOOL_VERSIONS)
	@verilator --version; slang --version; sby --version; yosys -V; openroad -version


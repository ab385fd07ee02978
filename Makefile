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
TESTS ?= dv
VERILATOR_LINT := verilator --lint-only -Wall lint/verilator.vlt --top-module $(TOP)
SLANG_LINT := slang --top $(TOP) --quiet

.PHONY: help lint test test-slow elab coverage formal mutants synth pnr pnr-equiv accuracy ci versions gate-sim gate-reset

help:
	@echo "make lint | test | test-slow | elab | ci | coverage | formal | mutants | synth | synth-ecn | equiv-ecn | pnr | pnr-equiv | gate-sim | gate-reset | accuracy | versions"

# Lint of the shipped build, with flops and with macro models
lint:
	$(VERILATOR_LINT) -f $(TOP_FILES)
	$(VERILATOR_LINT) -DKL_ASAP7_MACROS -f $(TOP_FILES) -f $(MACRO_MODELS)
	$(SLANG_LINT) -f $(TOP_FILES)
	$(SLANG_LINT) -DKL_ASAP7_MACROS -f $(TOP_FILES) -f $(MACRO_MODELS)
	@echo "lint: clean"

# Testbenches run in parallel, one per core
PYTEST_JOBS ?= auto
test:
	$(PYTEST) -n $(PYTEST_JOBS) -m "not slow and not verilator" $(TESTS)

# The long tests: the 200-frame acceptance run, the throughput run and the rest of the top level
test-slow:
	$(PYTEST) -n $(PYTEST_JOBS) -m "slow and not verilator" $(TESTS)

elab:
	$(ELAB_CMD)
	@echo "elab: no latches, loops, undriven or multiply driven nets"

ci: lint test elab mutants

# Line coverage: every testbench again on Verilator, then one merged report
coverage:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	touch $(BUILD)/coverage/start
	KL_SIM=verilator $(PYTEST) -n $(PYTEST_JOBS) -m "not slow and not verilator" $(TESTS)
	files=$$(find $(BUILD) -name coverage.dat -newer $(BUILD)/coverage/start); \
	if [ -z "$$files" ]; then echo "coverage: no coverage data was written"; exit 1; fi; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$files
	verilator_coverage --annotate $(BUILD)/coverage/annotated --annotate-min 1 $(BUILD)/coverage/merged.dat \
	  | tee $(BUILD)/coverage/summary.txt

FORMAL_JOBS := $(wildcard formal/*.sby)
formal:
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "formal: no proofs written yet (formal/*.sby)"; exit 1; fi
	mkdir -p $(BUILD)/formal
	@failed=""; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  if TMPDIR=/tmp sby -f -d $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1; \
	  then echo "formal: $$name PASS"; \
	  else echo "formal: $$name FAILED, see $(BUILD)/formal/$$name.log"; failed="$$failed $$name"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed or undecided:$$failed"; exit 1; fi

MUTANTS_SCRIPT := dv/mutants/run.py
# The rows of the units listed in dv/mutants/ci_units.txt; a survivor fails the target
mutants:
	python3 $(MUTANTS_SCRIPT) --ci --out $(BUILD)/mutants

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

# One unit alone, such as make synth-ecn: rtl/kl_ecn.f if there is one, else kl_pkg and rtl/kl_ecn.sv
unit_sources = $(if $(wildcard rtl/kl_$(1).f),rtl/kl_$(1).f,rtl/kl_pkg.sv rtl/kl_$(1).sv)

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
pnr:
	@if [ -z "$(FLOW_HOME)" ]; then echo "$@: FLOW_HOME is not set"; exit 1; fi
	$(MAKE) $(if $(PNR_UNIT),synth-$(PNR_UNIT),synth)
	mkdir -p $(PNR_OUT)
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

# Gate-level runs of the synthesized top, which is synthesized again when an RTL file is newer
GATE_NETLIST := $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_RTL := $(wildcard rtl/*.sv) $(TOP_FILES)
GATE_TIMEOUT_S ?= 14400

$(GATE_NETLIST): $(GATE_RTL)
	$(MAKE) synth

# One short decode on the top-level testbench (KL_GATE_FRAMES, default 1)
gate-sim: $(GATE_NETLIST)
	KL_BUILD_DIR=$(abspath $(BUILD)) KL_GATE_TIMEOUT_S=$(GATE_TIMEOUT_S) $(PYTEST) dv/gate/gate_sim.py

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


# Command lines of the team's simulator, synthesis, router and equivalence tools

SIMULATOR_BIN  := poppy
SYNTHESIS_BIN  := gatesyn
ROUTER_BIN     := laypnr
EQUIVALENCE_BIN := eqcheck

NPROC := $(shell nproc)

# ASAP7 libraries at the slow corner, RVT, standard cells first
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Elaboration: latches, combinational loops, undriven and multiply driven nets are refused
ELAB_CMD = $(SYNTHESIS_BIN) lint --top $(TOP) --rules chip --no-latches -f $(TOP_FILES)

# Synthesis of SYN_TOP from SYN_SOURCES into SYN_OUT; the script prints the worst setup slack
SYN_EFFORT ?= 2
SYNTH_CMD = KL_ROOT=$(CURDIR) KL_SYN_TOP=$(SYN_TOP) KL_SYN_SOURCES="$(SYN_SOURCES)" \
  KL_SYN_DEFINES="$(SYN_DEFINES)" KL_SYN_OUT=$(SYN_OUT) KL_SYN_SDC=$(SDC) \
  KL_SYN_LIBS="$(ASAP7_SLOW_LIBS) $(SYN_MACRO_LIBS)" KL_SYN_DONT_USE="$(ASAP7_DONT_USE)" \
  KL_SYN_THREADS=$(NPROC) KL_SYN_EFFORT=$(SYN_EFFORT) \
  $(SYNTHESIS_BIN) tools/synth.tcl

# Layout: the stock flow on the router, from the synthesized netlist
PNR_CMD = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  OPENROAD_EXE=$(shell command -v $(ROUTER_BIN)) NUM_CORES=$(NPROC) \
  WORK_HOME=$(PNR_OUT) DESIGN_NAME=$(PNR_TOP) SYNTH_NETLIST_FILES=$(PNR_NETLIST)

# Equivalence of a synthesized netlist against its RTL, from the reference and job that tools/equiv.sh writes
EQUIV_CMD = KL_ROOT=$(CURDIR) KL_EQ_TOP=$(SYN_TOP) KL_EQ_SOURCES="$(SYN_SOURCES)" \
  KL_EQ_DEFINES="$(SYN_DEFINES)" KL_EQ_DIR=$(SYN_OUT) \
  KL_EQ_LIBS="$(ASAP7_SLOW_LIBS) $(SYN_MACRO_LIBS)" \
  bash tools/equiv.sh

# Gate-level simulation: the platform's RVT cell models with their specify blocks off, from X
ASAP7_CELL_MODEL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(ASAP7_CELL_MODEL_DIR)/empty.v
GATE_RESET_CMD = $(SIMULATOR_BIN) sim --top tb_gate_reset --seed 1 --timescale 1ns/1ps -nospecify \
  rtl/kl_pkg.sv -f $(MACRO_MODELS) $(ASAP7_CELL_MODELS) $(GATE_NETLIST) dv/gate/tb_gate_reset.sv

TOOL_VERSIONS = \
  $(SIMULATOR_BIN) --version; \
  $(SYNTHESIS_BIN) --version; \
  $(ROUTER_BIN) -version; \
  $(EQUIVALENCE_BIN) --version

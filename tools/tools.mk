# SIMULATION
SIM_SEED ?= 1
SIM = poppy sim +incdir+rtl --timescale 1ns/1ps --seed $(SIM_SEED) --stop-after-errors 20
SIM_SEED_ARG = --seed $(1)
SIM_RANDOM = $(SIM) --two-state=random:$(SIM_SEED) --two-state-module pn_bpu
SIM_RANDOM_OF = $(SIM) --two-state=random:$(2) --two-state-module $(1)
# Gate-level runs use the kit's cell models without timing, in four states, so
# that registers and RAMs start unknown.
SIM_GATES_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
SIM_GATES = $(SIM) -nospecify $(addprefix -v ,$(SIM_GATES_CELLS))

# ELABORATION CHECK
ELAB_OF = gatesyn lint --top $(1) --rules chip --no-latches
ELAB = $(call ELAB_OF,pn_bpu)
ELAB_MODELS = --ours

# SYNTHESIS
SYNTH = gatesyn tools/synth.tcl

# EQUIVALENCE
EQUIV = eqcheck --config
# EQUIV_NETLIST SYNTH_DIR NETLIST TOP WORK_DIR
EQUIV_NETLIST = tools/eqcheck_netlist.sh

# LAYOUT
# Stock flow run by laypnr
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES)

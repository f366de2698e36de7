# SIMULATION
SIM_SEED ?= 1
SIM = poppy sim +incdir+rtl --timescale 1ns/1ps --seed $(SIM_SEED)
SIM_SEED_ARG = --seed $(1)
SIM_RANDOM = $(SIM) --two-state=random:$(SIM_SEED) --two-state-module pn_bpu
SIM_RANDOM_OF = $(SIM) --two-state=random:$(2) --two-state-module $(1)

# ELABORATION CHECK
ELAB = gatesyn lint --top pn_bpu --rules chip --no-latches
ELAB_MODELS = --ours

# SYNTHESIS
SYNTH = gatesyn tools/synth.tcl

# EQUIVALENCE
EQCHECK = eqcheck --config

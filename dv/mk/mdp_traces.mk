# PINITE-MDP TRACES
# This file is read before work.mk, and rule targets are expanded as they are
# read, so TRACE_DIR gets its value here as well.
TRACE_DIR ?= build/traces
MDP_PROGRAMS := sort hash interp matrix lz vm calls
MDP_PROGRAM_TRACES := $(foreach p,$(MDP_PROGRAMS),$(TRACE_DIR)/$(p).mtrace)
MDP_STORE_SHARE := 0.35
mdp_check = python3 dv/scripts/mdp_gen.py --check $(1) $(2) || { rm -f $(1); exit 1; }

$(MDP_PROGRAM_TRACES): $(TRACE_DIR)/%.mtrace: $(TRACE_DIR)/%.elf dv/scripts/trace.py dv/scripts/mdp_gen.py
	python3 dv/scripts/trace.py $< --memory $@
	@$(call mdp_check,$@,--min-ops 10000)

# Synthetic dependence traces
# Each seed has its own mix of patterns. A trace fails its rule when fewer than
# a fifth of its loads overlap a recent store.
MDP_DEP_SEEDS := 1 2 3
MDP_DEP_1 := --body 40 --max-lag 2 --distance 2 --alternate 1 --readers 1 --independent 2
MDP_DEP_2 := --body 32 --max-lag 2 --distance 1 --alternate 2 --readers 1 --independent 2
MDP_DEP_3 := --body 48 --max-lag 3 --distance 1 --alternate 1 --readers 2 --independent 1
MDP_DEP_OPS := 60000
MDP_DEP_TRACES := $(foreach s,$(MDP_DEP_SEEDS),$(TRACE_DIR)/mdp_dep_$(s).mtrace)

$(MDP_DEP_TRACES): $(TRACE_DIR)/mdp_dep_%.mtrace: dv/scripts/mdp_gen.py | $(TRACE_DIR)
	python3 dv/scripts/mdp_gen.py --seed $* $(MDP_DEP_$*) --ops $(MDP_DEP_OPS) \
	  --store-share $(MDP_STORE_SHARE) $@
	@$(call mdp_check,$@,--store-share $(MDP_STORE_SHARE) --min-ops $(MDP_DEP_OPS) --min-alias 20)

# Throughput stream
# 100,000 groups of 2.5 ops on average take 250,000 ops, and the margin covers
# the spread of the group sizes that the testbench draws.
MDP_THROUGHPUT_TRACE := $(TRACE_DIR)/mdp_throughput.mtrace

$(MDP_THROUGHPUT_TRACE): dv/scripts/mdp_gen.py | $(TRACE_DIR)
	python3 dv/scripts/mdp_gen.py --throughput --seed 1 --ops 260000 --store-share $(MDP_STORE_SHARE) $@
	@$(call mdp_check,$@,--store-share $(MDP_STORE_SHARE) --min-ops 260000 --max-alias 10)

MDP_TRACES := $(MDP_DEP_TRACES) $(MDP_THROUGHPUT_TRACE) $(MDP_PROGRAM_TRACES)

.PHONY: mdp_traces
mdp_traces traces: $(MDP_TRACES)

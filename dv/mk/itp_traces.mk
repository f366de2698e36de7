# INDIRECT-BRANCH TRACES
# This file is read before work.mk, and rule targets are expanded as they are
# read, so TRACE_DIR gets its value here as well.
TRACE_DIR ?= build/traces
ITP_PROGRAMS := sort hash interp matrix lz vm calls
ITP_PROGRAM_TRACES := $(foreach p,$(ITP_PROGRAMS),$(TRACE_DIR)/$(p).itrace)

$(ITP_PROGRAM_TRACES): $(TRACE_DIR)/%.itrace: $(TRACE_DIR)/%.elf dv/scripts/trace.py
	python3 dv/scripts/trace.py $< --indirect $@

.SECONDARY: $(TRACE_DIR)/vm.elf $(TRACE_DIR)/calls.elf

# Synthetic interpreter traces
# The seeds span the handler counts and loop lengths of the accuracy target.
# The central-dispatch trace runs the loop of seed 1. A trace that cannot be
# predicted from its last eight targets fails the rule.
ITP_INTERP_SEEDS := 1 2 3
ITP_INTERP_1 := --handlers 16 --length 256 --calls 3
ITP_INTERP_2 := --handlers 24 --length 192 --calls 2
ITP_INTERP_3 := --handlers 32 --length 256 --calls 4
ITP_INTERP_BRANCHES := 100000
ITP_INTERP_THREADED := $(foreach s,$(ITP_INTERP_SEEDS),$(TRACE_DIR)/interp_$(s).itrace)
ITP_INTERP_CENTRAL := $(TRACE_DIR)/interp_central_1.itrace
ITP_INTERP_TRACES := $(ITP_INTERP_THREADED) $(ITP_INTERP_CENTRAL)
itp_gen_check = python3 dv/scripts/itp_gen.py --check $(1) --min 95 || { rm -f $(1); exit 1; }

$(ITP_INTERP_THREADED): $(TRACE_DIR)/interp_%.itrace: dv/scripts/itp_gen.py | $(TRACE_DIR)
	python3 dv/scripts/itp_gen.py --seed $* $(ITP_INTERP_$*) --dispatch threaded \
	  --branches $(ITP_INTERP_BRANCHES) $@
	@$(call itp_gen_check,$@)

$(ITP_INTERP_CENTRAL): $(TRACE_DIR)/interp_central_%.itrace: dv/scripts/itp_gen.py | $(TRACE_DIR)
	python3 dv/scripts/itp_gen.py --seed $* $(ITP_INTERP_$*) --dispatch central \
	  --branches $(ITP_INTERP_BRANCHES) $@
	@$(call itp_gen_check,$@)

.PHONY: itp_traces
itp_traces traces: $(ITP_PROGRAM_TRACES) $(ITP_INTERP_TRACES)

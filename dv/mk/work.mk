# WORKLOAD TRACES
TRACE_DIR := build/traces
WORK_DIR := build/work
CASES := dv/tests/cases
PROGRAMS := sort hash interp matrix lz
THRESHOLD_SEEDS := 1 2 3

RV_CC := riscv64-unknown-elf-gcc
RV_CFLAGS := -O2 -march=rv64gc -mabi=lp64d -ffreestanding -nostdlib -static \
  -fno-tree-loop-distribute-patterns
RV_RUNTIME := $(CASES)/start.S $(CASES)/rt.c

PROGRAM_TRACES := $(foreach p,$(PROGRAMS),$(TRACE_DIR)/$(p).trace)
THRESHOLD_TRACES := $(foreach s,$(THRESHOLD_SEEDS),$(TRACE_DIR)/threshold_$(s).trace)
THROUGHPUT_TRACE := $(TRACE_DIR)/throughput.trace

$(TRACE_DIR)/%.elf: $(CASES)/%.c $(RV_RUNTIME) $(CASES)/rt.h | $(TRACE_DIR)
	$(RV_CC) $(RV_CFLAGS) -o $@ $(RV_RUNTIME) $< -lgcc

$(TRACE_DIR)/%.trace: $(TRACE_DIR)/%.elf dv/scripts/trace.py
	python3 dv/scripts/trace.py $< $@

# 96 sites, 2 of them coin flips, so about 1% of branches cannot be predicted
$(TRACE_DIR)/threshold_%.trace: dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py threshold --seed $* --sites 96 --inputs 2 --branches 100000 $@

$(THROUGHPUT_TRACE): dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py throughput --seed 1 --branches 200000 --two 0.3 $@

.SECONDARY: $(foreach p,$(PROGRAMS),$(TRACE_DIR)/$(p).elf)

.PHONY: traces
traces: $(PROGRAM_TRACES) $(THRESHOLD_TRACES) $(THROUGHPUT_TRACE)

$(TRACE_DIR) $(WORK_DIR):
	@mkdir -p $@

# WORKLOAD TRACES
TRACE_DIR := build/traces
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

# Two of the 96 sites are coin flips, so about 1% of branches cannot be
# predicted.
$(TRACE_DIR)/threshold_%.trace: dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py threshold --seed $* --sites 96 --inputs 2 --branches 100000 $@

$(THROUGHPUT_TRACE): dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py throughput --seed 1 --branches 200000 --two 0.3 $@

.SECONDARY: $(foreach p,$(PROGRAMS),$(TRACE_DIR)/$(p).elf)

.PHONY: traces
traces: $(PROGRAM_TRACES) $(THRESHOLD_TRACES) $(THROUGHPUT_TRACE)

$(TRACE_DIR):
	@mkdir -p $@

# TRACE-DRIVEN TESTS
# make test runs the first CUT_BRANCHES branches of each program trace, one
# threshold seed and the full throughput trace. make targets runs every trace in
# full and prints the measured targets.
WORK_SIM = $(SIM) -f dv/tb/work/tb.f --top tb_work
CUT_BRANCHES := 20000

define program_test
TESTS += trace_$(1)
trace_$(1)_CMD = $$(WORK_SIM) +TEST=program +TRACE=$(TRACE_DIR)/$(1).trace +BRANCHES=$(CUT_BRANCHES) \
  +MAKE=build/test/trace_$(1).status
build/test/trace_$(1).status: $(TRACE_DIR)/$(1).trace

TARGET_TESTS += target_$(1)
target_$(1)_CMD = $$(WORK_SIM) +TEST=program +TRACE=$(TRACE_DIR)/$(1).trace +MAKE=build/test/target_$(1).status
build/test/target_$(1).status: $(TRACE_DIR)/$(1).trace
endef

define threshold_test
TARGET_TESTS += threshold_$(1)
threshold_$(1)_CMD = $$(WORK_SIM) +TEST=threshold +TRACE=$(TRACE_DIR)/threshold_$(1).trace \
  +MAKE=build/test/threshold_$(1).status
build/test/threshold_$(1).status: $(TRACE_DIR)/threshold_$(1).trace
endef

$(foreach p,$(PROGRAMS),$(eval $(call program_test,$(p))))
$(foreach s,$(THRESHOLD_SEEDS),$(eval $(call threshold_test,$(s))))

TARGET_TESTS += throughput throughput_disabled
throughput_CMD = $(WORK_SIM) +TEST=throughput +TRACE=$(THROUGHPUT_TRACE) +MAKE=build/test/throughput.status
throughput_disabled_CMD = $(WORK_SIM) +TEST=throughput_disabled +TRACE=$(THROUGHPUT_TRACE) \
  +MAKE=build/test/throughput_disabled.status
build/test/throughput.status build/test/throughput_disabled.status: $(THROUGHPUT_TRACE)

# Training at full throughput
TARGET_TESTS += throughput_train throughput_train_cut
throughput_train_CMD = $(WORK_SIM) +TEST=throughput_train +TRACE=$(THROUGHPUT_TRACE) \
  +MAKE=build/test/throughput_train.status
throughput_train_TIMEOUT := 1800
throughput_train_cut_CMD = $(WORK_SIM) +TEST=throughput_train +TRACE=$(THROUGHPUT_TRACE) \
  +BRANCHES=$(CUT_BRANCHES) +MAKE=build/test/throughput_train_cut.status
build/test/throughput_train.status build/test/throughput_train_cut.status: $(THROUGHPUT_TRACE)

TESTS += threshold_1 throughput

.PHONY: targets
targets: $(foreach t,$(TARGET_TESTS),build/test/$(t).status)
	@grep -h '^TARGET' $(foreach t,$(TARGET_TESTS),build/test/$(t).log)
	@! grep -L '^TEST PASSED' $(foreach t,$(TARGET_TESTS),build/test/$(t).log) | grep .

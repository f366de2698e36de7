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
# threshold seed, the full throughput trace and the first WALK_BLOCKS blocks of
# the walk traces. make targets runs every trace in full and prints the
# measured targets.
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

# LOOP WALK TRACES
# Fetch walks a 4,096-block image in loops of 10, 20 or 30 blocks. The random
# traces draw each two-branch block with probability 0.3, the even one spreads
# them three in ten, and the pairs trace has two branches in every block.
WALK_SEEDS := 1 2 3 4
WALK_RANDOM_TRACE := $(TRACE_DIR)/walk_random_1.trace
WALK_EVEN_TRACE := $(TRACE_DIR)/walk_even_1.trace
WALK_PAIRS_TRACE := $(TRACE_DIR)/walk_pairs.trace
WALK_BLOCKS := 20000

$(TRACE_DIR)/walk_random_%.trace: dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py walk --seed $* --placement random --two 0.3 --branches 200000 $@

$(TRACE_DIR)/walk_even_%.trace: dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py walk --seed $* --placement even --two 0.3 --branches 200000 $@

$(WALK_PAIRS_TRACE): dv/scripts/gen.py | $(TRACE_DIR)
	python3 dv/scripts/gen.py walk --seed 1 --placement random --two 1.0 --branches 40000 $@

traces: $(foreach s,$(WALK_SEEDS),$(TRACE_DIR)/walk_random_$(s).trace) $(WALK_EVEN_TRACE) $(WALK_PAIRS_TRACE)

# WALK TESTS
# walk_cmd TEST TRACE ARGS NAME
walk_cmd = $(WORK_SIM) +TEST=$(1) +TRACE=$(2) $(3) +MAKE=build/test/$(4).status
WALK_CUT := +BLOCKS=$(WALK_BLOCKS)

TARGET_TESTS += walk_random walk_train
walk_random_CMD = $(call walk_cmd,walk,$(WALK_RANDOM_TRACE),+LATENCY=45 +ENABLE=0,walk_random)
walk_train_CMD = $(call walk_cmd,walk,$(WALK_EVEN_TRACE),+LATENCY=40 +ENABLE=1,walk_train)
walk_train_TIMEOUT := 3600

TESTS += walk_random_cut walk_random_cut_38 walk_train_cut ring_room_31 ring_room_32
walk_random_cut_CMD = $(call walk_cmd,walk,$(WALK_RANDOM_TRACE),+LATENCY=45 +ENABLE=0 $(WALK_CUT),walk_random_cut)
walk_random_cut_KNOWN_FAIL = two-branch blocks placed at random fill the ring at a 45-cycle commit latency
walk_random_cut_38_CMD = $(call walk_cmd,walk,$(WALK_RANDOM_TRACE),+LATENCY=38 +ENABLE=0 $(WALK_CUT),walk_random_cut_38)
walk_train_cut_CMD = $(call walk_cmd,walk,$(WALK_EVEN_TRACE),+LATENCY=40 +ENABLE=1 $(WALK_CUT),walk_train_cut)
walk_train_cut_KNOWN_FAIL = training while a new loop warms up stalls retire, which lengthens the commit latency
ring_room_31_CMD = $(call walk_cmd,ring_room,$(WALK_PAIRS_TRACE),+LATENCY=31,ring_room_31)
ring_room_32_CMD = $(call walk_cmd,ring_room,$(WALK_PAIRS_TRACE),+LATENCY=32,ring_room_32)

build/test/walk_random.status build/test/walk_random_cut.status build/test/walk_random_cut_38.status: \
  $(WALK_RANDOM_TRACE)
build/test/walk_train.status build/test/walk_train_cut.status: $(WALK_EVEN_TRACE)
build/test/ring_room_31.status build/test/ring_room_32.status: $(WALK_PAIRS_TRACE)

# The spread of the refused cycles over four seeds, first 20,000 blocks at a
# 45-cycle commit latency. The runs only measure, so a missed target does not
# fail them.
WALK_SPREAD := $(foreach s,$(WALK_SEEDS),walk_spread_$(s))
WALK_SPREAD_ARGS := +LATENCY=45 +ENABLE=0 $(WALK_CUT) +NO_TARGETS
define walk_spread_test
walk_spread_$(1)_CMD = $$(call walk_cmd,walk,$(TRACE_DIR)/walk_random_$(1).trace,$(WALK_SPREAD_ARGS),walk_spread_$(1))
build/test/walk_spread_$(1).status: $(TRACE_DIR)/walk_random_$(1).trace
endef
$(foreach s,$(WALK_SEEDS),$(eval $(call walk_spread_test,$(s))))

.PHONY: walk_spread
walk_spread: $(foreach t,$(WALK_SPREAD),build/test/$(t).status)
	@grep -H '^walk: .* cycles refused' $(foreach t,$(WALK_SPREAD),build/test/$(t).log)
	@! grep -L '^TEST PASSED' $(foreach t,$(WALK_SPREAD),build/test/$(t).log) | grep .

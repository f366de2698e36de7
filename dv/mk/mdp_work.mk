# PINITE-MDP TRACE-DRIVEN TESTS
# make test runs cut versions of the throughput, intake and accuracy runs.
# make targets runs them in full and prints the measured targets. The traces
# come from mdp_traces.mk, which is read first. Program traces give figures
# for information only, so their runs do not enforce the accuracy target.
MDP_WORK_SIM = $(SIM) -f dv/tb_mdp/work/tb.f --top tb_mdp_top
MDP_SYNTHETIC_TRACES = $(filter-out $(MDP_PROGRAM_TRACES),$(MDP_TRACES))
MDP_FIRST_TRACE = $(firstword $(MDP_SYNTHETIC_TRACES))
MDP_WORK_TIMEOUT := 2400
mdp_trace_name = $(basename $(notdir $(1)))

# CUT RUNS
TESTS += mdp_work_throughput_cut mdp_work_intake_cut mdp_work_accuracy_cut
mdp_work_throughput_cut_CMD = $(MDP_WORK_SIM) --seed 401 +TEST=throughput +NAME=mdp_work_throughput_cut \
  +TRACE=$(MDP_THROUGHPUT_TRACE) +GROUPS=20000
mdp_work_intake_cut_CMD = $(MDP_WORK_SIM) --seed 402 +TEST=intake +NAME=mdp_work_intake_cut +CYCLES=20000
mdp_work_accuracy_cut_CMD = $(MDP_WORK_SIM) --seed 403 +TEST=accuracy +NAME=mdp_work_accuracy_cut \
  +TRACE=$(MDP_FIRST_TRACE) +LOADS=40000
build/test/mdp_work_throughput_cut.status: $(MDP_THROUGHPUT_TRACE)
build/test/mdp_work_accuracy_cut.status: $(MDP_FIRST_TRACE)

# FULL RUNS
MDP_TARGET_TESTS := mdp_throughput mdp_intake
mdp_throughput_CMD = $(MDP_WORK_SIM) --seed 411 +TEST=throughput +NAME=mdp_throughput +TRACE=$(MDP_THROUGHPUT_TRACE)
mdp_intake_CMD = $(MDP_WORK_SIM) --seed 412 +TEST=intake +NAME=mdp_intake
mdp_throughput_TIMEOUT := $(MDP_WORK_TIMEOUT)
mdp_intake_TIMEOUT := $(MDP_WORK_TIMEOUT)
build/test/mdp_throughput.status: $(MDP_THROUGHPUT_TRACE)

define mdp_accuracy_test
MDP_TARGET_TESTS += mdp_accuracy_$(call mdp_trace_name,$(1))
mdp_accuracy_$(call mdp_trace_name,$(1))_CMD = $$(MDP_WORK_SIM) --seed 413 +TEST=accuracy \
  +NAME=mdp_accuracy_$(call mdp_trace_name,$(1)) +TRACE=$(1) $(if $(filter $(1),$(MDP_PROGRAM_TRACES) $(MDP_THROUGHPUT_TRACE)),+NO_TARGETS)
mdp_accuracy_$(call mdp_trace_name,$(1))_TIMEOUT := $(MDP_WORK_TIMEOUT)
build/test/mdp_accuracy_$(call mdp_trace_name,$(1)).status: $(1)
endef

$(foreach t,$(MDP_TRACES),$(eval $(call mdp_accuracy_test,$(t))))

TARGET_TESTS += $(MDP_TARGET_TESTS)

# A target list that a later include sets afresh would drop these runs
# without a word, so the check of the list fails instead.
.PHONY: targets mdp_target_list
targets: mdp_target_list
mdp_target_list:
	@missing="$(filter-out $(TARGET_TESTS),$(MDP_TARGET_TESTS))"; \
	if [ -n "$$missing" ]; then echo "not in TARGET_TESTS: $$missing"; exit 1; fi

# PINITE-ITP TRACE-DRIVEN TESTS
# make test runs cut versions of the throughput, accuracy and program runs.
# make targets runs every trace in full and prints the measured targets.
# The traces and ITP_PROGRAMS come from itp_traces.mk, which is read first.
ITP_WORK_SIM = $(SIM) -f dv/tb_itp/work/tb.f --top tb_itp_work
ITP_TRACE_DIR := $(TRACE_DIR)
ITP_ACCURACY_TRACES := interp_1 interp_2 interp_3 interp_central_1
ITP_THROUGHPUT_TRACE := $(ITP_TRACE_DIR)/interp_1.itrace
ITP_CUT_PROGRAM := vm

# sort, hash, matrix and lz make no indirect branch, so their traces hold
# nothing to measure.
ITP_TARGET_PROGRAMS := $(filter interp vm calls,$(ITP_PROGRAMS))
ITP_WORK_TIMEOUT := 2400

# CUT RUNS
TESTS += itp_work_throughput_cut itp_work_accuracy_cut itp_work_events_cut itp_work_program_cut
itp_work_throughput_cut_CMD = $(ITP_WORK_SIM) --seed 201 +TEST=throughput +NAME=itp_work_throughput_cut \
  +TRACE=$(ITP_THROUGHPUT_TRACE) +BLOCKS=12000
itp_work_accuracy_cut_CMD = $(ITP_WORK_SIM) --seed 202 +TEST=accuracy +NAME=itp_work_accuracy_cut \
  +TRACE=$(ITP_TRACE_DIR)/interp_1.itrace +BRANCHES=12000
itp_work_events_cut_CMD = $(ITP_WORK_SIM) --seed 203 +TEST=accuracy +GAPS +NAME=itp_work_events_cut \
  +TRACE=$(ITP_TRACE_DIR)/interp_2.itrace +BRANCHES=12000
itp_work_program_cut_CMD = $(ITP_WORK_SIM) --seed 204 +TEST=program +NAME=itp_work_program_cut \
  +TRACE=$(ITP_TRACE_DIR)/$(ITP_CUT_PROGRAM).itrace +BRANCHES=4000
build/test/itp_work_throughput_cut.status: $(ITP_THROUGHPUT_TRACE)
build/test/itp_work_accuracy_cut.status: $(ITP_TRACE_DIR)/interp_1.itrace
build/test/itp_work_events_cut.status: $(ITP_TRACE_DIR)/interp_2.itrace
build/test/itp_work_program_cut.status: $(ITP_TRACE_DIR)/$(ITP_CUT_PROGRAM).itrace

# FULL RUNS
ITP_TARGET_TESTS := itp_throughput
itp_throughput_CMD = $(ITP_WORK_SIM) --seed 211 +TEST=throughput +NAME=itp_throughput \
  +TRACE=$(ITP_THROUGHPUT_TRACE)
itp_throughput_TIMEOUT := $(ITP_WORK_TIMEOUT)
build/test/itp_throughput.status: $(ITP_THROUGHPUT_TRACE)

define itp_accuracy_test
ITP_TARGET_TESTS += itp_accuracy_$(1) itp_accuracy_events_$(1)
itp_accuracy_$(1)_CMD = $$(ITP_WORK_SIM) --seed 212 +TEST=accuracy +NAME=itp_accuracy_$(1) \
  +TRACE=$(ITP_TRACE_DIR)/$(1).itrace
itp_accuracy_events_$(1)_CMD = $$(ITP_WORK_SIM) --seed 213 +TEST=accuracy +GAPS \
  +NAME=itp_accuracy_events_$(1) +TRACE=$(ITP_TRACE_DIR)/$(1).itrace
itp_accuracy_$(1)_TIMEOUT := $(ITP_WORK_TIMEOUT)
itp_accuracy_events_$(1)_TIMEOUT := $(ITP_WORK_TIMEOUT)
build/test/itp_accuracy_$(1).status build/test/itp_accuracy_events_$(1).status: $(ITP_TRACE_DIR)/$(1).itrace
endef

define itp_program_test
ITP_TARGET_TESTS += itp_program_$(1)
itp_program_$(1)_CMD = $$(ITP_WORK_SIM) --seed 214 +TEST=program +NAME=itp_program_$(1) \
  +TRACE=$(ITP_TRACE_DIR)/$(1).itrace
itp_program_$(1)_TIMEOUT := $(ITP_WORK_TIMEOUT)
build/test/itp_program_$(1).status: $(ITP_TRACE_DIR)/$(1).itrace
endef

$(foreach t,$(ITP_ACCURACY_TRACES),$(eval $(call itp_accuracy_test,$(t))))
$(foreach p,$(ITP_TARGET_PROGRAMS),$(eval $(call itp_program_test,$(p))))

TARGET_TESTS += $(ITP_TARGET_TESTS)

# A target list that a later include sets afresh would drop these runs
# without a word, so the check of the list fails instead.
.PHONY: targets itp_target_list
targets: itp_target_list
itp_target_list:
	@missing="$(filter-out $(TARGET_TESTS),$(ITP_TARGET_TESTS))"; \
	if [ -n "$$missing" ]; then echo "not in TARGET_TESTS: $$missing"; exit 1; fi

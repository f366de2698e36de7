# LANE SIZE SWEEP
# Every program and threshold trace runs in full at each lane size, with the
# training stress run. The targets are reported but not enforced (+NO_TARGETS).
# This file is read before work.mk, so the trace names are listed here and
# checked against the lists of work.mk when the sweep runs.
LANE_SIZES := 1 2 3 4
LANE_TRACES := sort hash interp matrix lz threshold_1 threshold_2 threshold_3 throughput
LANE_TIMEOUT := 3600

lane_test = $(if $(filter threshold_%,$(1)),threshold,$(if $(filter throughput,$(1)),throughput,program))

# The stress trace has two branches in every block on a 256-block footprint,
# which keeps slot 0 falling through while every commit trains. Its branches
# commit 20 cycles after their block, early enough for the ring to allow two
# commits a cycle.
STRESS_TRACE := build/traces/stress.trace
STRESS_ARGS := +RESOLVE_DELAY=18

$(STRESS_TRACE): dv/scripts/gen.py
	@mkdir -p $(@D)
	python3 dv/scripts/gen.py throughput --seed 1 --branches 40000 --two 1.0 --footprint 256 $@

define lane_run
lane$(1)_$(2)_CMD = $$(WORK_SIM) -GLANE_W=$(1) +NO_TARGETS +TEST=$(3) +TRACE=build/traces/$(4).trace $(5) \
  +MAKE=build/test/lane$(1)_$(2).status
lane$(1)_$(2)_TIMEOUT := $(LANE_TIMEOUT)
build/test/lane$(1)_$(2).status: build/traces/$(4).trace
LANE_STATUS += build/test/lane$(1)_$(2).status
endef

LANE_STATUS :=
$(foreach w,$(LANE_SIZES),\
  $(foreach t,$(LANE_TRACES),$(eval $(call lane_run,$(w),$(t),$(call lane_test,$(t)),$(t))))\
  $(eval $(call lane_run,$(w),stress,throughput_train,stress,$(STRESS_ARGS))))

.PHONY: lane_sweep
lane_sweep: $(LANE_STATUS)
	$(if $(filter-out $(LANE_TRACES),$(PROGRAMS) $(addprefix threshold_,$(THRESHOLD_SEEDS)) throughput),\
	  $(error lane.mk misses traces: $(filter-out $(LANE_TRACES),$(PROGRAMS) $(addprefix threshold_,$(THRESHOLD_SEEDS)) throughput)))
	@python3 dv/scripts/sweep_table.py --sizes $(LANE_SIZES) --runs $(LANE_TRACES) stress | tee build/test/lane_sweep.txt; \
	  exit $${PIPESTATUS[0]}

# LANE CELLS
LANE_F := rtl/pn_wgt.f

build/lane_cells/%/synth.log: FORCE
	@mkdir -p $(@D)
	$(SYNTH) pn_wgt $(LANE_F) syn/pn_bpu.sdc $(@D) -define PN_ASAP7 -parameter LANE_W=$* \
	  > $@ 2>&1 || { tail -20 $@; exit 1; }

.PHONY: lane_cells
lane_cells: $(foreach w,$(LANE_SIZES),build/lane_cells/$(w)/synth.log)
	@for w in $(LANE_SIZES); do \
	  echo "LANE_W=$$w $$(grep -h '^cells \|^registers ' build/lane_cells/$$w/synth.log | tr '\n' ' ')"; \
	done | tee build/lane_cells/summary.txt

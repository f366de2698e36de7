include tools/tools.mk

SHELL := /bin/bash
.DEFAULT_GOAL := ci

RTL_F := rtl/pn_bpu.f
MODELS := $(sort $(wildcard dv/models/*.v))
SMALL := H=3 LOG2N=3 RING_W=3 UQ_W=2
SMALL_TOP := $(SMALL) LANE_W=1
TEST_TIMEOUT ?= 600

TESTS :=
TARGET_TESTS :=
-include $(sort $(wildcard dv/mk/*.mk))

.PHONY: ci lint test elab synth synth_itp synth_mdp pnr formal mutants clean FORCE

# The steps run one after another, each with every job slot, and a failing
# step does not stop the later ones.
CI_STEPS := lint elab test mutants formal coverage

ci:
	@status=0; \
	for step in $(CI_STEPS); do \
	  $(MAKE) --no-print-directory $$step || { echo "ci step failed: $$step"; status=1; }; \
	done; \
	echo "tests: $$(cat build/test/summary.txt 2>/dev/null || echo '0 passed, 1 failed')"; \
	exit $$status

# LINT
ITP_F := rtl/pn_itp.f
ITP_SMALL := T0_W=3 NT=2 TAB_W=3 RING_W=2 UQ_W=2
MDP_F := rtl/pn_mdp.f
MDP_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2
LINT_BUILDS := full full_asap7 small itp_full itp_asap7 itp_small mdp_full mdp_asap7 mdp_small
full_DEFS :=
full_PARAMS :=
small_DEFS :=
small_PARAMS := $(SMALL_TOP)
full_asap7_DEFS := PN_ASAP7
full_asap7_PARAMS :=
itp_full_DEFS :=
itp_full_PARAMS :=
itp_asap7_DEFS := PN_ASAP7
itp_asap7_PARAMS :=
itp_small_DEFS :=
itp_small_PARAMS := $(ITP_SMALL)
mdp_full_DEFS :=
mdp_full_PARAMS :=
mdp_asap7_DEFS := PN_ASAP7
mdp_asap7_PARAMS :=
mdp_small_DEFS :=
mdp_small_PARAMS := $(MDP_SMALL)
lint_top = $(if $(filter itp_%,$(1)),pn_itp,$(if $(filter mdp_%,$(1)),pn_mdp,pn_bpu))
lint_f = $(if $(filter itp_%,$(1)),$(ITP_F),$(if $(filter mdp_%,$(1)),$(MDP_F),$(RTL_F)))

lint_files = $(if $($(1)_DEFS),$(MODELS)) -f $(call lint_f,$(1))
VERILATOR_LINT = verilator --lint-only -Wall
SLANG = slang --quiet

build/lint/verilator_%.log: FORCE | build/lint
	$(VERILATOR_LINT) --top-module $(call lint_top,$*) $(addprefix -D,$($*_DEFS)) \
	  $(addprefix -G,$($*_PARAMS)) $(call lint_files,$*) > $@ 2>&1 || { cat $@; exit 1; }

build/lint/slang_%.log: FORCE | build/lint
	$(SLANG) --top $(call lint_top,$*) $(addprefix -D ,$($*_DEFS)) $(addprefix -G ,$($*_PARAMS)) \
	  $(call lint_files,$*) > $@ 2>&1 && ! grep -q 'warning:' $@ || { cat $@; exit 1; }

lint: $(foreach b,$(LINT_BUILDS),build/lint/verilator_$(b).log build/lint/slang_$(b).log)
	@echo "lint clean: $(LINT_BUILDS)"

# ELABORATION
build/elab/pn_bpu.log: FORCE | build/elab
	$(ELAB) -f $(RTL_F) > $@ 2>&1 || { cat $@; exit 1; }

build/elab/pn_bpu_asap7.log: FORCE | build/elab
	$(ELAB) -D PN_ASAP7 $(foreach m,$(MODELS),$(ELAB_MODELS) $(m)) -f $(RTL_F) > $@ 2>&1 || { cat $@; exit 1; }

build/elab/pn_itp.log: FORCE | build/elab
	$(call ELAB_OF,pn_itp) -f $(ITP_F) > $@ 2>&1 || { cat $@; exit 1; }

build/elab/pn_itp_asap7.log: FORCE | build/elab
	$(call ELAB_OF,pn_itp) -D PN_ASAP7 $(foreach m,$(MODELS),$(ELAB_MODELS) $(m)) -f $(ITP_F) \
	  > $@ 2>&1 || { cat $@; exit 1; }

build/elab/pn_mdp.log: FORCE | build/elab
	$(call ELAB_OF,pn_mdp) -f $(MDP_F) > $@ 2>&1 || { cat $@; exit 1; }

build/elab/pn_mdp_asap7.log: FORCE | build/elab
	$(call ELAB_OF,pn_mdp) -D PN_ASAP7 $(foreach m,$(MODELS),$(ELAB_MODELS) $(m)) -f $(MDP_F) \
	  > $@ 2>&1 || { cat $@; exit 1; }

elab: build/elab/pn_bpu.log build/elab/pn_bpu_asap7.log build/elab/pn_itp.log build/elab/pn_itp_asap7.log \
      build/elab/pn_mdp.log build/elab/pn_mdp_asap7.log
	@echo "elab clean"

# SYNTHESIS
synth: | build/synth
	cat syn/pn_bpu.sdc syn/synth_margin.sdc > build/synth/pn_bpu_margin.sdc
	$(SYNTH) pn_bpu $(RTL_F) build/synth/pn_bpu_margin.sdc build/synth PN_ASAP7 2>&1 | tee build/synth/synth.log; \
	  exit $${PIPESTATUS[0]}

synth_itp: | build/synth_itp
	cat syn/pn_itp.sdc syn/synth_margin.sdc > build/synth_itp/pn_itp_margin.sdc
	$(SYNTH) pn_itp $(ITP_F) build/synth_itp/pn_itp_margin.sdc build/synth_itp PN_ASAP7 2>&1 \
	  | tee build/synth_itp/synth.log; exit $${PIPESTATUS[0]}

synth_mdp: | build/synth_mdp
	cat syn/pn_mdp.sdc syn/synth_margin.sdc > build/synth_mdp/pn_mdp_margin.sdc
	$(SYNTH) pn_mdp $(MDP_F) build/synth_mdp/pn_mdp_margin.sdc build/synth_mdp PN_ASAP7 2>&1 \
	  | tee build/synth_mdp/synth.log; exit $${PIPESTATUS[0]}

# LAYOUT
# The laid-out configuration has eight banks in place of 32, which keeps the
# layout near 100,000 cells. Sub-bank depth, ring, update queue and lane are as
# delivered, so the P1 sum, ring restore and lane op paths keep their full
# logic depth. pn_wgt, pn_sum and pn_trn keep their hierarchy for the bound
# monitors of the testbench.
PNR_PARAMS := H=7 LOG2N=10 RING_W=6 UQ_W=4 LANE_W=3
PNR_KEEP := pn_wgt pn_sum pn_trn
PNR_DIR := build/pnr
PNR_WORK := $(abspath $(PNR_DIR)/flow)
PNR_RESULTS := $(PNR_WORK)/results/asap7/pn_bpu/base
PNR_REPORTS := $(PNR_WORK)/reports/asap7/pn_bpu/base
PNR_LOGS := $(PNR_WORK)/logs/asap7/pn_bpu/base
PNR_STEPS := pnr_synth pnr_layout pnr_report pnr_equiv pnr_gates pnr_itp pnr_mdp
PNR_GATE_TESTS := random_mix:2 reset_midtraffic:22

pnr: | $(PNR_DIR)
	@rm -f $(PNR_DIR)/times.txt; status=0; \
	for step in $(PNR_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "pnr step failed: $$step"; status=1; }; \
	  echo "$$step $$(( $$(date +%s) - start )) s" >> $(PNR_DIR)/times.txt; \
	done; \
	cat $(PNR_DIR)/times.txt; \
	exit $$status

pnr_synth: | $(PNR_DIR)
	rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	$(SYNTH) pn_bpu $(RTL_F) syn/pn_bpu.sdc $(PNR_DIR)/synth -define PN_ASAP7 \
	  $(addprefix -parameter ,$(PNR_PARAMS)) $(addprefix -keep ,$(PNR_KEEP)) -reference \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@grep -h '^cells \|^registers \|^area \|FLOW-040\]' $(PNR_DIR)/synth/synth.log

pnr_layout: | $(PNR_DIR)
	rm -rf $(PNR_WORK)
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/pn_bpu.v) finish \
	  > $(PNR_DIR)/layout.log 2>&1 || { tail -30 $(PNR_DIR)/layout.log; exit 1; }

pnr_report: | $(PNR_DIR)
	python3 syn/pnr_report.py --check $(PNR_REPORTS) $(PNR_LOGS) | tee $(PNR_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}

pnr_equiv: | $(PNR_DIR)
	$(EQUIV_NETLIST) $(PNR_DIR)/synth $(PNR_RESULTS)/6_final.v pn_bpu $(PNR_DIR)/equiv \
	  > $(PNR_DIR)/equiv.log 2>&1; status=$$?; tail -1 $(PNR_DIR)/equiv.log; exit $$status

# GATE LEVEL
# Shells give the kept modules of the netlist the parameters that the testbench
# and its monitors read.
pnr_gates: | $(PNR_DIR)
	rm -rf $(PNR_DIR)/gates && mkdir -p $(PNR_DIR)/gates
	python3 dv/gl/shells.py $(PNR_DIR)/synth/pn_bpu.v $(PNR_DIR)/gates/netlist.v \
	  $(PNR_DIR)/gates/shells.v $(addprefix --module ,pn_bpu $(PNR_KEEP)) \
	  $(addprefix --param ,$(PNR_PARAMS))
	@status=0; \
	for run in $(PNR_GATE_TESTS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(PNR_DIR)/gates/$$test.log; \
	  $(SIM_GATES) $(call SIM_SEED_ARG,$$seed) $(MODELS) $(PNR_DIR)/gates/shells.v \
	    $(PNR_DIR)/gates/netlist.v -f dv/gl/tb_gates.f dv/gl/pn_bpu_known_chk.sv \
	    --top tb_top $(addprefix -G,$(PNR_PARAMS)) +TEST=$$test > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED:' $$log && grep -q '^known outputs:' $$log; then \
	    echo "PASS     $$test (gates) $$(grep '^known outputs:' $$log)"; \
	  else \
	    echo "FAIL     $$test (gates), see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

# TESTS
# A test passes when its command exits 0 and its log holds a line starting
# "TEST PASSED:". Every test gets a wall-clock limit (<name>_TIMEOUT or
# TEST_TIMEOUT seconds).
build/test/%.status: FORCE | build/test
	$(file >build/test/$*.sh,$($*_CMD))
	@rm -f build/test/$*.log $@; \
	$(if $(strip $($*_CMD)),timeout -k 10 $(or $($*_TIMEOUT),$(TEST_TIMEOUT)) \
	  bash -o pipefail build/test/$*.sh > build/test/$*.log 2>&1, \
	  echo "no command for $*" > build/test/$*.log; false); rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASSED:' build/test/$*.log; then \
	  result=PASS; \
	elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	  result=TIMEOUT; \
	else \
	  result=FAIL; \
	fi; \
	echo "$$result $$rc" > $@; \
	printf '%-8s %s%s\n' "$$result" "$*" "$(if $($*_KNOWN_FAIL), (known: $($*_KNOWN_FAIL)))"

test: $(foreach t,$(TESTS),build/test/$(t).status)
	@pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  r=$$(cut -d' ' -f1 build/test/$$t.status 2>/dev/null); \
	  [ -f build/test/$$t.log ] || r=MISSING; \
	  if [ "$$r" = PASS ]; then pass=$$((pass + 1)); continue; fi; \
	  case " $(KNOWN_FAILS) " in \
	    *" $$t "*) known=$$((known + 1)); echo "known failing: $$t ($$r)";; \
	    *) fail=$$((fail + 1)); echo "failed: $$t ($$r, see build/test/$$t.log)";; \
	  esac; \
	done; \
	if [ -z "$(strip $(TESTS))" ]; then echo "no tests defined"; fail=$$((fail + 1)); fi; \
	echo "$$pass passed, $$fail failed" | tee build/test/summary.txt; \
	[ $$known -eq 0 ] || echo "$$known known failing"; \
	[ $$fail -eq 0 ]

KNOWN_FAILS = $(foreach t,$(TESTS),$(if $($(t)_KNOWN_FAIL),$(t)))

# FORMAL
# The unbounded task "prove" runs in CI only where it closes in seconds, and
# the others run by hand.
FORMAL := $(patsubst dv/formal/%.sby,%,$(sort $(wildcard dv/formal/*/*.sby)))
FORMAL_PROVE := sum/sum rcv/rcv csr/csr itp_rcv/recovery itp_upd/training mdp_blk/answers mdp_blk/schedule

formal: $(foreach f,$(FORMAL),build/formal/$(subst /,.,$(f)).log) \
        $(foreach f,$(FORMAL_PROVE),build/formal/$(subst /,.,$(f)).prove)
	@echo "formal bounded checks passed: $(FORMAL)"
	@echo "formal unbounded proofs passed: $(FORMAL_PROVE)"

build/formal/%.log: FORCE | build/formal
	sby -f -d build/formal/$*_bmc dv/formal/$(subst .,/,$*).sby bmc > $@ 2>&1 || { tail -20 $@; exit 1; }

build/formal/%.prove: FORCE | build/formal
	sby -f -d build/formal/$*_prove dv/formal/$(subst .,/,$*).sby prove > $@ 2>&1 || { tail -20 $@; exit 1; }

# MUTANTS
# Every row must be killed by its test, but for at most two waived rows.
MUTANT_IDS := $(shell awk -F'\t' '/^M[0-9]/ {print $$1}' dv/mutants/mutants.tsv 2>/dev/null)

build/mutants/%.status: FORCE | build/mutants
	@dv/mutants/run.sh $*

mutants: $(foreach m,$(MUTANT_IDS),build/mutants/$(m).status)
	@killed=0; equivalent=0; waived=0; other=0; \
	for m in $(MUTANT_IDS); do \
	  r=$$(cat build/mutants/$$m.status 2>/dev/null || echo MISSING); \
	  case $$r in \
	    KILLED) killed=$$((killed + 1));; \
	    EQUIVALENT) equivalent=$$((equivalent + 1));; \
	    WAIVED) waived=$$((waived + 1));; \
	    *) other=$$((other + 1)); echo "not killed: $$m ($$r)";; \
	  esac; \
	done; \
	echo "$$killed killed, $$equivalent proved equivalent, $$waived waived, $$other not killed"; \
	[ -n "$(MUTANT_IDS)" ] && [ $$other -eq 0 ] && [ $$waived -le 2 ]

build/lint build/elab build/synth build/synth_itp build/synth_mdp build/pnr build/test build/formal build/mutants:
	@mkdir -p $@

clean:
	rm -rf build

FORCE:

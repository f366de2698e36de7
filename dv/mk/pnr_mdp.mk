# PINITE-MDP LAYOUT
# The block is laid out whole at its delivered size. pn_mtab keeps its
# hierarchy, so that the memories whose write pins the gate-level shell reads
# keep their path under u_mtab.
PNR_MDP_DIR := build/pnr_mdp
PNR_MDP_WORK := $(abspath $(PNR_MDP_DIR)/flow)
PNR_MDP_RESULTS := $(PNR_MDP_WORK)/results/asap7/pn_mdp/base
PNR_MDP_REPORTS := $(PNR_MDP_WORK)/reports/asap7/pn_mdp/base
PNR_MDP_LOGS := $(PNR_MDP_WORK)/logs/asap7/pn_mdp/base
PNR_MDP_KEEP := pn_mtab
PNR_MDP_STEPS := pnr_mdp_synth pnr_mdp_layout pnr_mdp_report pnr_mdp_equiv pnr_mdp_gates
PNR_MDP_GATE_TESTS := random_mix:302

.PHONY: pnr_mdp $(PNR_MDP_STEPS)

pnr_mdp: | $(PNR_MDP_DIR)
	@rm -f $(PNR_MDP_DIR)/times.txt; status=0; \
	for step in $(PNR_MDP_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "pnr_mdp step failed: $$step"; status=1; }; \
	  echo "$$step $$(( $$(date +%s) - start )) s" >> $(PNR_MDP_DIR)/times.txt; \
	done; \
	cat $(PNR_MDP_DIR)/times.txt; \
	exit $$status

pnr_mdp_synth: | $(PNR_MDP_DIR)
	rm -rf $(PNR_MDP_DIR)/synth && mkdir -p $(PNR_MDP_DIR)/synth
	$(SYNTH) pn_mdp $(MDP_F) syn/pn_mdp.sdc $(PNR_MDP_DIR)/synth -define PN_ASAP7 \
	  $(addprefix -keep ,$(PNR_MDP_KEEP)) -reference \
	  > $(PNR_MDP_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_MDP_DIR)/synth/synth.log; exit 1; }
	@grep -h '^cells \|^registers \|^area \|FLOW-040\]' $(PNR_MDP_DIR)/synth/synth.log

pnr_mdp_layout: | $(PNR_MDP_DIR)
	rm -rf $(PNR_MDP_WORK)
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/mdp_config.mk) WORK_HOME=$(PNR_MDP_WORK) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_MDP_DIR)/synth/pn_mdp.v) finish \
	  > $(PNR_MDP_DIR)/layout.log 2>&1 || { tail -30 $(PNR_MDP_DIR)/layout.log; exit 1; }

pnr_mdp_report: | $(PNR_MDP_DIR)
	python3 syn/pnr_report.py --check $(PNR_MDP_REPORTS) $(PNR_MDP_LOGS) | tee $(PNR_MDP_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}

pnr_mdp_equiv: | $(PNR_MDP_DIR)
	$(EQUIV_NETLIST) $(PNR_MDP_DIR)/synth $(PNR_MDP_RESULTS)/6_final.v pn_mdp $(PNR_MDP_DIR)/equiv \
	  > $(PNR_MDP_DIR)/equiv.log 2>&1; status=$$?; tail -1 $(PNR_MDP_DIR)/equiv.log; exit $$status

# PINITE-MDP GATE LEVEL
# The netlist's top is renamed, so that the shell carries the parameters that
# the testbench and the protocol checker give pn_mdp.
pnr_mdp_gates: | $(PNR_MDP_DIR)
	rm -rf $(PNR_MDP_DIR)/gates && mkdir -p $(PNR_MDP_DIR)/gates
	sed 's/^module pn_mdp(/module pn_mdp_gates(/' $(PNR_MDP_DIR)/synth/pn_mdp.v > $(PNR_MDP_DIR)/gates/netlist.v
	@[ $$(grep -c '^module pn_mdp_gates(' $(PNR_MDP_DIR)/gates/netlist.v) -eq 1 ] || \
	  { echo "pnr_mdp_gates: no single module pn_mdp in the netlist"; exit 1; }
	@status=0; \
	for run in $(PNR_MDP_GATE_TESTS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(PNR_MDP_DIR)/gates/$$test.log; \
	  $(SIM_GATES) $(call SIM_SEED_ARG,$$seed) $(MODELS) $(PNR_MDP_DIR)/gates/netlist.v \
	    -f dv/gl/tb_gates_mdp.f --top tb_mdp_top +TEST=$$test > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED:' $$log && grep -q '^known outputs:' $$log; then \
	    echo "PASS     $$test (gates) $$(grep '^known outputs:' $$log)"; \
	  else \
	    echo "FAIL     $$test (gates), see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

$(PNR_MDP_DIR):
	@mkdir -p $@

# PINITE-ITP LAYOUT
# The block is laid out whole at its delivered size. pn_itab keeps its
# hierarchy, so that the table writes which the testbench compares stay named
# at its ports in the netlist.
PNR_ITP_DIR := build/pnr_itp
PNR_ITP_WORK := $(abspath $(PNR_ITP_DIR)/flow)
PNR_ITP_RESULTS := $(PNR_ITP_WORK)/results/asap7/pn_itp/base
PNR_ITP_REPORTS := $(PNR_ITP_WORK)/reports/asap7/pn_itp/base
PNR_ITP_LOGS := $(PNR_ITP_WORK)/logs/asap7/pn_itp/base
PNR_ITP_KEEP := pn_itab
PNR_ITP_STEPS := pnr_itp_synth pnr_itp_layout pnr_itp_report pnr_itp_equiv pnr_itp_gates
PNR_ITP_GATE_TESTS := random_mix:102

.PHONY: pnr_itp $(PNR_ITP_STEPS)

pnr_itp: | $(PNR_ITP_DIR)
	@rm -f $(PNR_ITP_DIR)/times.txt; status=0; \
	for step in $(PNR_ITP_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "pnr_itp step failed: $$step"; status=1; }; \
	  echo "$$step $$(( $$(date +%s) - start )) s" >> $(PNR_ITP_DIR)/times.txt; \
	done; \
	cat $(PNR_ITP_DIR)/times.txt; \
	exit $$status

pnr_itp_synth: | $(PNR_ITP_DIR)
	rm -rf $(PNR_ITP_DIR)/synth && mkdir -p $(PNR_ITP_DIR)/synth
	$(SYNTH) pn_itp $(ITP_F) syn/pn_itp.sdc $(PNR_ITP_DIR)/synth -define PN_ASAP7 \
	  $(addprefix -keep ,$(PNR_ITP_KEEP)) -reference \
	  > $(PNR_ITP_DIR)/synth/synth.log 2>&1 || { tail -20 $(PNR_ITP_DIR)/synth/synth.log; exit 1; }
	@grep -h '^cells \|^registers \|^area \|FLOW-040\]' $(PNR_ITP_DIR)/synth/synth.log

pnr_itp_layout: | $(PNR_ITP_DIR)
	rm -rf $(PNR_ITP_WORK)
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/itp_config.mk) WORK_HOME=$(PNR_ITP_WORK) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_ITP_DIR)/synth/pn_itp.v) finish \
	  > $(PNR_ITP_DIR)/layout.log 2>&1 || { tail -30 $(PNR_ITP_DIR)/layout.log; exit 1; }

pnr_itp_report: | $(PNR_ITP_DIR)
	python3 syn/pnr_report.py --check $(PNR_ITP_REPORTS) $(PNR_ITP_LOGS) | tee $(PNR_ITP_DIR)/report.txt; \
	  exit $${PIPESTATUS[0]}

pnr_itp_equiv: | $(PNR_ITP_DIR)
	$(EQUIV_NETLIST) $(PNR_ITP_DIR)/synth $(PNR_ITP_RESULTS)/6_final.v pn_itp $(PNR_ITP_DIR)/equiv \
	  > $(PNR_ITP_DIR)/equiv.log 2>&1; status=$$?; tail -1 $(PNR_ITP_DIR)/equiv.log; exit $$status

# PINITE-ITP GATE LEVEL
# The netlist's top is renamed, so that the shell carries the parameters that
# the testbench and the protocol checker give pn_itp.
pnr_itp_gates: | $(PNR_ITP_DIR)
	rm -rf $(PNR_ITP_DIR)/gates && mkdir -p $(PNR_ITP_DIR)/gates
	sed 's/^module pn_itp(/module pn_itp_gates(/' $(PNR_ITP_DIR)/synth/pn_itp.v > $(PNR_ITP_DIR)/gates/netlist.v
	@[ $$(grep -c '^module pn_itp_gates(' $(PNR_ITP_DIR)/gates/netlist.v) -eq 1 ] || \
	  { echo "pnr_itp_gates: no single module pn_itp in the netlist"; exit 1; }
	@status=0; \
	for run in $(PNR_ITP_GATE_TESTS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(PNR_ITP_DIR)/gates/$$test.log; \
	  $(SIM_GATES) $(call SIM_SEED_ARG,$$seed) $(MODELS) $(PNR_ITP_DIR)/gates/netlist.v \
	    -f dv/gl/tb_gates_itp.f --top tb_itp_top +TEST=$$test > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^TEST PASSED:' $$log && grep -q '^known outputs:' $$log; then \
	    echo "PASS     $$test (gates) $$(grep '^known outputs:' $$log)"; \
	  else \
	    echo "FAIL     $$test (gates), see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

$(PNR_ITP_DIR):
	@mkdir -p $@

MCSR_FILES := rtl/pn_rst_sync.v rtl/pn_mcsr.v dv/sva/pn_mcsr_chk.sv dv/unit/mcsr/tb_pn_mcsr.sv
MCSR_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2

TESTS += mcsr_unit mcsr_unit_small mcsr_unit_random_start
mcsr_unit_CMD = $(SIM) $(MCSR_FILES) --top tb_pn_mcsr
mcsr_unit_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(MCSR_SMALL)) $(MCSR_FILES) --top tb_pn_mcsr
mcsr_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_mcsr,7) $(MCSR_FILES) --top tb_pn_mcsr

MREQ_FILES := rtl/pn_rst_sync.v rtl/pn_mreq.v dv/sva/pn_mreq_chk.sv dv/unit/mreq/tb_pn_mreq.sv

TESTS += mreq_unit mreq_unit_small
mreq_unit_CMD = $(SIM) $(MREQ_FILES) --top tb_pn_mreq
mreq_unit_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(MCSR_SMALL)) $(MREQ_FILES) --top tb_pn_mreq

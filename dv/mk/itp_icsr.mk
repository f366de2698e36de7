ICSR_FILES := rtl/pn_rst_sync.v rtl/pn_icsr.v dv/sva/pn_icsr_chk.sv dv/unit/icsr/tb_pn_icsr.sv
ICSR_SMALL := T0_W=3 NT=2 TAB_W=3 RING_W=2 UQ_W=2

TESTS += icsr_unit icsr_unit_small icsr_unit_random_start
icsr_unit_CMD = $(SIM) $(ICSR_FILES) --top tb_pn_icsr
icsr_unit_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(ICSR_SMALL)) $(ICSR_FILES) --top tb_pn_icsr
icsr_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_icsr,7) $(ICSR_FILES) --top tb_pn_icsr

IREQ_FILES := rtl/pn_ireq.v dv/sva/pn_ireq_chk.sv dv/unit/ireq/tb_pn_ireq.sv

TESTS += ireq_unit ireq_unit_small
ireq_unit_CMD = $(SIM) $(IREQ_FILES) --top tb_pn_ireq
ireq_unit_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(ICSR_SMALL)) $(IREQ_FILES) --top tb_pn_ireq

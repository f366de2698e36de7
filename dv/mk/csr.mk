CSR_FILES := rtl/pn_rst_sync.v rtl/pn_csr.v dv/sva/pn_csr_chk.sv dv/unit/csr/tb_pn_csr.sv

TESTS += csr csr_random_start csr_small
csr_CMD = $(SIM) $(CSR_FILES) --top tb_pn_csr
csr_random_start_CMD = $(call SIM_RANDOM_OF,pn_csr,7) $(CSR_FILES) --top tb_pn_csr
csr_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(SMALL)) $(CSR_FILES) --top tb_pn_csr

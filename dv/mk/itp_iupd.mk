TESTS += iupd_unit iupd_unit_small iupd_unit_random_start
iupd_unit_CMD = $(SIM) -f dv/unit/iupd/tb.f --top tb_iupd --seed 1
iupd_unit_small_CMD = $(SIM) -f dv/unit/iupd/tb.f --top tb_iupd --seed 2 +define+TB_IUPD_SMALL
iupd_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_iupd,7) -f dv/unit/iupd/tb.f --top tb_iupd

TESTS += itrk_unit itrk_unit_small itrk_unit_random_start
itrk_unit_CMD = $(SIM) -f dv/unit/itrk/tb.f --top tb_itrk --seed 1
itrk_unit_small_CMD = $(SIM) -f dv/unit/itrk/tb_small.f --top tb_itrk_small --seed 1
itrk_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_itrk,7) -f dv/unit/itrk/tb.f --top tb_itrk

TESTS += trn_unit trn_unit_small
trn_unit_CMD = $(SIM) -f dv/unit/trn/tb.f --top tb_trn --seed 1
trn_unit_small_CMD = $(SIM) -f dv/unit/trn/tb.f --top tb_trn --seed 1 +define+TB_TRN_SMALL

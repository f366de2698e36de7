TESTS += trk_unit trk_unit_small trk_unit_asap7
trk_unit_CMD = $(SIM) -f dv/unit/trk/tb.f --top tb_trk --seed 1
trk_unit_small_CMD = $(SIM) -f dv/unit/trk/tb_small.f --top tb_trk_small --seed 1
trk_unit_asap7_CMD = $(SIM) -f dv/unit/trk/tb_asap7.f --top tb_trk --seed 1

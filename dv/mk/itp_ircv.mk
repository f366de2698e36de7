TESTS += ircv_unit ircv_unit_small
ircv_unit_CMD = $(SIM) -f dv/unit/ircv/tb.f --top tb_ircv --seed 1
ircv_unit_small_CMD = $(SIM) -f dv/unit/ircv/tb.f --top tb_ircv --seed 2 -GT0_W=3 -GNT=2 -GTAB_W=3 -GRING_W=2

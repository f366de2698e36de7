TESTS += wgt_unit wgt_unit_small wgt_unit_random_start
wgt_unit_CMD = $(SIM) -f dv/unit/wgt/tb.f --top tb_wgt
wgt_unit_small_CMD = $(SIM) $(call SIM_SEED_ARG,3) $(addprefix -G,$(SMALL)) -GLANE_W=1 -f dv/unit/wgt/tb.f --top tb_wgt
wgt_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_wgt,7) -f dv/unit/wgt/tb.f --top tb_wgt
TESTS += wgt_unit_lane16
wgt_unit_lane16_CMD = $(SIM) $(call SIM_SEED_ARG,5) -GLANE_W=4 -f dv/unit/wgt/tb.f --top tb_wgt

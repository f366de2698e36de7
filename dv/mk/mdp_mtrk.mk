MTRK_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2

TESTS += mtrk_unit mtrk_unit_small mtrk_unit_full mtrk_unit_small_full mtrk_unit_random_start
mtrk_unit_CMD = $(SIM) -f dv/unit/mtrk/tb.f --top tb_mtrk --seed 1
mtrk_unit_small_CMD = $(SIM) -f dv/unit/mtrk/tb.f --top tb_mtrk --seed 2 $(addprefix -G,$(MTRK_SMALL))
mtrk_unit_full_CMD = $(SIM) -f dv/unit/mtrk/tb.f --top tb_mtrk --seed 3 -G NEAR_FULL=1 -G CYCLES=200000
mtrk_unit_small_full_CMD = $(SIM) -f dv/unit/mtrk/tb.f --top tb_mtrk --seed 4 $(addprefix -G,$(MTRK_SMALL)) \
  -G NEAR_FULL=1
mtrk_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_mtrk,7) -f dv/unit/mtrk/tb.f --top tb_mtrk --seed 5

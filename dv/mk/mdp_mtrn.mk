MTRN_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2

TESTS += mtrn_unit mtrn_unit_small mtrn_unit_random_start
mtrn_unit_CMD = $(SIM) -f dv/unit/mtrn/tb.f --top tb_mtrn --seed 1
mtrn_unit_small_CMD = $(SIM) -f dv/unit/mtrn/tb.f --top tb_mtrn --seed 2 $(addprefix -G,$(MTRN_SMALL))
mtrn_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_mtrn,7) -f dv/unit/mtrn/tb.f --top tb_mtrn

MTAB_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2

TESTS += mtab_unit mtab_unit_small mtab_unit_asap7 mtab_unit_small_asap7 mtab_unit_random_start
mtab_unit_CMD = $(SIM) -f dv/unit/mtab/tb.f --top tb_mtab --seed 1
mtab_unit_small_CMD = $(SIM) -f dv/unit/mtab/tb.f --top tb_mtab --seed 2 $(addprefix -G,$(MTAB_SMALL))
mtab_unit_asap7_CMD = $(SIM) -f dv/unit/mtab/tb_asap7.f --top tb_mtab --seed 3
mtab_unit_small_asap7_CMD = $(SIM) -f dv/unit/mtab/tb_asap7.f --top tb_mtab --seed 4 \
  $(addprefix -G,$(MTAB_SMALL))
mtab_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_mtab,5) -f dv/unit/mtab/tb.f --top tb_mtab

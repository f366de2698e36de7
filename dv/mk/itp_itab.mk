ITAB_SMALL := T0_W=3 NT=2 TAB_W=3 RING_W=2 UQ_W=2

TESTS += itab_unit itab_unit_small itab_unit_asap7 itab_unit_small_asap7 itab_unit_random_start
itab_unit_CMD = $(SIM) -f dv/unit/itab/tb.f --top tb_itab --seed 1
itab_unit_small_CMD = $(SIM) -f dv/unit/itab/tb.f --top tb_itab --seed 2 $(addprefix -G,$(ITAB_SMALL))
itab_unit_asap7_CMD = $(SIM) -f dv/unit/itab/tb_asap7.f --top tb_itab --seed 3
itab_unit_small_asap7_CMD = $(SIM) -f dv/unit/itab/tb_asap7.f --top tb_itab --seed 4 \
  $(addprefix -G,$(ITAB_SMALL))
itab_unit_random_start_CMD = $(call SIM_RANDOM_OF,pn_itab,5) -f dv/unit/itab/tb.f --top tb_itab

TESTS += itab_ram itab_ram_asap7
itab_ram_CMD = $(SIM) rtl/pn_ram_1r1w.v dv/unit/itab/tb_ram.sv --top tb_ram --seed 6
itab_ram_asap7_CMD = $(SIM) +define+PN_ASAP7 $(MODELS) rtl/pn_ram_1r1w.v dv/unit/itab/tb_ram.sv --top tb_ram \
  --seed 7

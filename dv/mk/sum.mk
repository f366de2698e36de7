TESTS += sum_unit
sum_unit_CMD = $(SIM) -f dv/unit/sum/tb.f --top tb_sum --seed 1
TESTS += sum_unit_small
sum_unit_small_CMD = $(SIM) -f dv/unit/sum/tb.f --top tb_sum --seed 3 $(addprefix -G,$(SMALL))

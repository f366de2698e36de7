TESTS += sum_unit
sum_unit_CMD = $(SIM) -f dv/unit/sum/tb.f --top tb_sum --seed 1

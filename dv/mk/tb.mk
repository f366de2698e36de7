TESTS += smoke
smoke_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 1 +TEST=smoke
TESTS += random_mix
random_mix_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 2 +TEST=random_mix
TESTS += random_recovery
random_recovery_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 3 +TEST=random_recovery
TESTS += slot0_taken
slot0_taken_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 4 +TEST=slot0_taken
TESTS += y_zero
y_zero_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 5 +TEST=y_zero
TESTS += neg_min
neg_min_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 6 +TEST=neg_min
TESTS += theta_edge
theta_edge_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 7 +TEST=theta_edge
TESTS += saturate
saturate_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 8 +TEST=saturate
TESTS += same_weight
same_weight_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 9 +TEST=same_weight
TESTS += dual_misp
dual_misp_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 10 +TEST=dual_misp
TESTS += res_consecutive
res_consecutive_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 11 +TEST=res_consecutive
TESTS += res_commit
res_commit_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 12 +TEST=res_commit
TESTS += redirect_flush
redirect_flush_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 13 +TEST=redirect_flush
TESTS += redirect_noreq
redirect_noreq_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 14 +TEST=redirect_noreq
TESTS += ring_full_redirect
ring_full_redirect_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 15 +TEST=ring_full_redirect
TESTS += ring_full_flush
ring_full_flush_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 16 +TEST=ring_full_flush
TESTS += flush_commit2
flush_commit2_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 17 +TEST=flush_commit2
TESTS += redirect_train_row
redirect_train_row_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 18 +TEST=redirect_train_row
TESTS += squash_after
squash_after_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 19 +TEST=squash_after
TESTS += uq_full
uq_full_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 20 +TEST=uq_full
TESTS += ctrl_midtraffic
ctrl_midtraffic_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 21 +TEST=ctrl_midtraffic
TESTS += reset_midtraffic
reset_midtraffic_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 22 +TEST=reset_midtraffic
TESTS += apb_regs
apb_regs_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 23 +TEST=apb_regs
TESTS += one_block_loop
one_block_loop_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 31 +TEST=one_block_loop
TESTS += stale_events
stale_events_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 32 +TEST=stale_events
TESTS += model_selftest
model_selftest_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 24 +TEST=model_selftest
TESTS += random_start
random_start_CMD = $(SIM_RANDOM) -f dv/tb/tb.f --top tb_top --seed 25 +TEST=random_start
TESTS += random_mix_small
random_mix_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 26 $(addprefix -G,$(SMALL_TOP)) +TEST=random_mix
TESTS += random_recovery_small
random_recovery_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 27 $(addprefix -G,$(SMALL_TOP)) +TEST=random_recovery
TESTS += ring_full_redirect_small
ring_full_redirect_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 28 $(addprefix -G,$(SMALL_TOP)) +TEST=ring_full_redirect
TESTS += uq_full_small
uq_full_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 29 $(addprefix -G,$(SMALL_TOP)) +TEST=uq_full
TESTS += dual_misp_small
dual_misp_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 30 $(addprefix -G,$(SMALL_TOP)) +TEST=dual_misp
TESTS += random_mix_lane16
random_mix_lane16_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 33 -GLANE_W=4 +TEST=random_mix
TESTS += reset_held_commit
reset_held_commit_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 34 +TEST=reset_held_commit
TESTS += reset_held_commit2
reset_held_commit2_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 35 +TEST=reset_held_commit2
TESTS += status_sweep_end
status_sweep_end_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 36 +TEST=status_sweep_end
TESTS += sqa_commit
sqa_commit_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 37 +TEST=sqa_commit
TESTS += reset_held_commit_small
reset_held_commit_small_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 38 $(addprefix -G,$(SMALL_TOP)) +TEST=reset_held_commit
TESTS += reset_held_events
reset_held_events_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 39 +TEST=reset_held_events
TESTS += flush_held_commit
flush_held_commit_CMD = $(SIM) -f dv/tb/tb.f --top tb_top --seed 40 +TEST=flush_held_commit

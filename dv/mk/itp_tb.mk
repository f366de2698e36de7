# PINITE-ITP TOP-LEVEL TESTS
ITP_TB = $(SIM) -f dv/tb_itp/tb.f --top tb_itp_top
ITP_SMALL := T0_W=3 NT=2 TAB_W=3 RING_W=2 UQ_W=2

TESTS += itp_model_selftest
itp_model_selftest_CMD = $(ITP_TB) --seed 101 +TEST=model_selftest
TESTS += itp_random_mix
itp_random_mix_CMD = $(ITP_TB) --seed 102 +TEST=random_mix
TESTS += itp_random_mix_2
itp_random_mix_2_CMD = $(ITP_TB) --seed 103 +TEST=random_mix
TESTS += itp_random_mix_3
itp_random_mix_3_CMD = $(ITP_TB) --seed 104 +TEST=random_mix
TESTS += itp_random_recovery
itp_random_recovery_CMD = $(ITP_TB) --seed 105 +TEST=random_recovery
TESTS += itp_random_recovery_2
itp_random_recovery_2_CMD = $(ITP_TB) --seed 106 +TEST=random_recovery
TESTS += itp_back_to_back
itp_back_to_back_CMD = $(ITP_TB) --seed 107 +TEST=back_to_back
TESTS += itp_ring_full_flush
itp_ring_full_flush_CMD = $(ITP_TB) --seed 108 +TEST=ring_full_flush
TESTS += itp_ring_full_redirect
itp_ring_full_redirect_CMD = $(ITP_TB) --seed 109 +TEST=ring_full_redirect
TESTS += itp_dual_redirect
itp_dual_redirect_CMD = $(ITP_TB) --seed 110 +TEST=dual_redirect
TESTS += itp_redirect_commit_flush
itp_redirect_commit_flush_CMD = $(ITP_TB) --seed 111 +TEST=redirect_commit_flush
TESTS += itp_squash_all
itp_squash_all_CMD = $(ITP_TB) --seed 112 +TEST=squash_all
TESTS += itp_redirect_p1
itp_redirect_p1_CMD = $(ITP_TB) --seed 113 +TEST=redirect_p1
TESTS += itp_lookup_update
itp_lookup_update_CMD = $(ITP_TB) --seed 114 +TEST=lookup_update
TESTS += itp_ctr_u_limits
itp_ctr_u_limits_CMD = $(ITP_TB) --seed 115 +TEST=ctr_u_limits
TESTS += itp_inflight_same
itp_inflight_same_CMD = $(ITP_TB) --seed 116 +TEST=inflight_same
TESTS += itp_enable_traffic
itp_enable_traffic_CMD = $(ITP_TB) --seed 117 +TEST=enable_traffic
TESTS += itp_apb_regs
itp_apb_regs_CMD = $(ITP_TB) --seed 118 +TEST=apb_regs
TESTS += itp_reset_midtraffic
itp_reset_midtraffic_CMD = $(ITP_TB) --seed 119 +TEST=reset_midtraffic
TESTS += itp_first_cycle
itp_first_cycle_CMD = $(ITP_TB) --seed 120 +TEST=first_cycle
TESTS += itp_gaps_redirects
itp_gaps_redirects_CMD = $(ITP_TB) --seed 121 +TEST=gaps_redirects
TESTS += itp_uq_full
itp_uq_full_CMD = $(ITP_TB) --seed 122 +TEST=uq_full
TESTS += itp_commit_order
itp_commit_order_CMD = $(ITP_TB) --seed 123 +TEST=commit_order
TESTS += itp_stall_counter_write
itp_stall_counter_write_CMD = $(ITP_TB) --seed 124 +TEST=stall_counter_write

# Small size
TESTS += itp_random_small
itp_random_small_CMD = $(ITP_TB) --seed 131 $(addprefix -G,$(ITP_SMALL)) +TEST=random_mix
TESTS += itp_random_small_2
itp_random_small_2_CMD = $(ITP_TB) --seed 132 $(addprefix -G,$(ITP_SMALL)) +TEST=random_mix
TESTS += itp_random_recovery_small
itp_random_recovery_small_CMD = $(ITP_TB) --seed 133 $(addprefix -G,$(ITP_SMALL)) +TEST=random_recovery
TESTS += itp_alloc_u_full
itp_alloc_u_full_CMD = $(ITP_TB) --seed 134 $(addprefix -G,$(ITP_SMALL)) +TEST=alloc_u_full
TESTS += itp_ring_full_redirect_small
itp_ring_full_redirect_small_CMD = $(ITP_TB) --seed 135 $(addprefix -G,$(ITP_SMALL)) +TEST=ring_full_redirect
TESTS += itp_dual_redirect_small
itp_dual_redirect_small_CMD = $(ITP_TB) --seed 136 $(addprefix -G,$(ITP_SMALL)) +TEST=dual_redirect
TESTS += itp_squash_all_small
itp_squash_all_small_CMD = $(ITP_TB) --seed 137 $(addprefix -G,$(ITP_SMALL)) +TEST=squash_all

# Random start state of every register of the block
TESTS += itp_random_start
itp_random_start_CMD = $(call SIM_RANDOM_OF,pn_itp,141) -f dv/tb_itp/tb.f --top tb_itp_top --seed 141 +TEST=random_start
TESTS += itp_random_start_2
itp_random_start_2_CMD = $(call SIM_RANDOM_OF,pn_itp,142) -f dv/tb_itp/tb.f --top tb_itp_top --seed 142 +TEST=random_start

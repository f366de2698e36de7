# PINITE-MDP TOP-LEVEL TESTS
MDP_TB = $(SIM) -f dv/tb_mdp/tb.f --top tb_mdp_top
MDP_TB_SMALL := SLOTS=2 SSIT_W=4 SSID_W=2 SQ_W=2 VQ_W=2

TESTS += mdp_model_selftest
mdp_model_selftest_CMD = $(MDP_TB) --seed 301 +TEST=model_selftest

# Random traffic
TESTS += mdp_random_mix mdp_random_mix_2 mdp_random_mix_3 mdp_random_mix_4
mdp_random_mix_CMD = $(MDP_TB) --seed 302 +TEST=random_mix
mdp_random_mix_2_CMD = $(MDP_TB) --seed 303 +TEST=random_mix
mdp_random_mix_3_CMD = $(MDP_TB) --seed 304 +TEST=random_mix
mdp_random_mix_4_CMD = $(MDP_TB) --seed 305 +TEST=random_mix

# Plan review rows M1 to M5
TESTS += mdp_squash mdp_reset_traffic mdp_clear_log2 mdp_clear_in_training mdp_enable_pending
mdp_squash_CMD = $(MDP_TB) --seed 311 +TEST=squash
mdp_reset_traffic_CMD = $(MDP_TB) --seed 312 +TEST=reset_traffic
mdp_clear_log2_CMD = $(MDP_TB) --seed 313 +TEST=clear_log2
mdp_clear_in_training_CMD = $(MDP_TB) --seed 314 +TEST=clear_in_training
mdp_enable_pending_CMD = $(MDP_TB) --seed 315 +TEST=enable_pending

# Directed cases
TESTS += mdp_group_one_set mdp_chain mdp_issue_race mdp_vio_entries mdp_vio_back_to_back mdp_sweep_vio
mdp_group_one_set_CMD = $(MDP_TB) --seed 321 +TEST=group_one_set
mdp_chain_CMD = $(MDP_TB) --seed 322 +TEST=chain
mdp_issue_race_CMD = $(MDP_TB) --seed 323 +TEST=issue_race
mdp_vio_entries_CMD = $(MDP_TB) --seed 324 +TEST=vio_entries
mdp_vio_back_to_back_CMD = $(MDP_TB) --seed 325 +TEST=vio_back_to_back
mdp_sweep_vio_CMD = $(MDP_TB) --seed 326 +TEST=sweep_vio
TESTS += mdp_log2_traffic mdp_enable_traffic mdp_apb_regs mdp_counters
mdp_log2_traffic_CMD = $(MDP_TB) --seed 327 +TEST=log2_traffic
mdp_enable_traffic_CMD = $(MDP_TB) --seed 328 +TEST=enable_traffic
mdp_apb_regs_CMD = $(MDP_TB) --seed 329 +TEST=apb_regs
mdp_counters_CMD = $(MDP_TB) --seed 330 +TEST=counters

# Meeting points of the interface chapter
TESTS += mdp_squash_flush mdp_issue_squash_race mdp_log2_at_interval
mdp_squash_flush_CMD = $(MDP_TB) --seed 331 +TEST=squash_flush
mdp_issue_squash_race_CMD = $(MDP_TB) --seed 332 +TEST=issue_squash_race
mdp_log2_at_interval_CMD = $(MDP_TB) --seed 333 +TEST=log2_at_interval

# Small size
TESTS += mdp_random_small mdp_random_small_2 mdp_random_small_3 mdp_squash_small mdp_reset_traffic_small
mdp_random_small_CMD = $(MDP_TB) --seed 341 $(addprefix -G,$(MDP_TB_SMALL)) +TEST=random_mix
mdp_random_small_2_CMD = $(MDP_TB) --seed 342 $(addprefix -G,$(MDP_TB_SMALL)) +TEST=random_mix
mdp_random_small_3_CMD = $(MDP_TB) --seed 343 $(addprefix -G,$(MDP_TB_SMALL)) +TEST=random_mix
mdp_squash_small_CMD = $(MDP_TB) --seed 344 $(addprefix -G,$(MDP_TB_SMALL)) +TEST=squash
mdp_reset_traffic_small_CMD = $(MDP_TB) --seed 345 $(addprefix -G,$(MDP_TB_SMALL)) +TEST=reset_traffic

# Random start state of every register of the block
TESTS += mdp_random_start mdp_random_start_2
mdp_random_start_CMD = $(call SIM_RANDOM_OF,pn_mdp,351) -f dv/tb_mdp/tb.f --top tb_mdp_top --seed 351 +TEST=random_start
mdp_random_start_2_CMD = $(call SIM_RANDOM_OF,pn_mdp,352) -f dv/tb_mdp/tb.f --top tb_mdp_top --seed 352 \
  +TEST=random_start

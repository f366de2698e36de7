# COVERAGE
COV := build/cov
COV_JOBS ?= 4
COV_GOAL ?= 90
COV_OPT ?= -O1

# Modules are kept apart (-fno-inline) so that the lanes and RAMs share their
# code. The generated code is built at -O1, because -Os takes a quarter hour on
# it and -O0 runs the tests four times slower. Width warnings are waived because
# they come only from integer arithmetic in the testbench classes and checkers,
# and make lint holds the RTL to -Wall. The control file must come before the
# testbench files, whose points it takes off. Toggles are counted on nets of up
# to 64 bits only, because Verilator 5.052 miscounts the bits above 31 of wider
# nets and reports toggles on constant bits.
VERILATOR_COV = verilator --binary --timing --assert --timescale 1ns/1ps \
  --coverage-line --coverage-toggle --coverage-max-width 64 --coverage-user -fno-inline \
  -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
  --build-jobs $(COV_JOBS) -MAKEFLAGS OPT_FAST=$(COV_OPT) -o vtb dv/cov/coverage.vlt

# BUILDS
COV_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/sva/*.sv \
  dv/unit/csr/*.sv dv/cov/coverage.vlt)
COV_BUILDS := top top_small csr csr_small
top_COV_ARGS := -f dv/tb/tb.f --top-module tb_top
top_small_COV_ARGS := $(top_COV_ARGS) $(addprefix -G,$(SMALL_TOP))
csr_COV_ARGS = +incdir+rtl $(CSR_FILES) --top-module tb_pn_csr
csr_small_COV_ARGS = $(csr_COV_ARGS) $(addprefix -G,$(SMALL))

define cov_build
	@mkdir -p $(@D)
	@echo "verilator build $*"
	@$(VERILATOR_COV) -Mdir $(@D) $($*_COV_ARGS) > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }
	@touch $@
endef

$(COV)/obj_%/vtb: $(COV_SOURCES) dv/mk/coverage.mk
	$(cov_build)

# Pinite-ITP builds: the top level at both sizes, and the table and update
# units alone for the points that the top level cannot drive.
ITP_COV_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f dv/tb_itp/*.sv dv/tb_itp/*.svh dv/tb_itp/*.f \
  dv/sva/*.sv dv/unit/itab/*.sv dv/unit/itab/*.f dv/unit/iupd/*.sv dv/unit/iupd/*.f dv/cov/coverage.vlt)
ITP_COV_BUILDS := itp itp_small itab_small iupd
itp_COV_ARGS := -f dv/tb_itp/tb.f --top-module tb_itp_top
itp_small_COV_ARGS = $(itp_COV_ARGS) $(addprefix -G,$(ITP_SMALL))
itab_small_COV_ARGS = +incdir+rtl -f dv/unit/itab/tb.f --top-module tb_itab $(addprefix -G,$(ITP_SMALL))
iupd_COV_ARGS := -f dv/unit/iupd/tb.f --top-module tb_iupd

$(foreach b,$(ITP_COV_BUILDS),$(COV)/obj_$(b)/vtb): $(COV)/obj_%/vtb: $(ITP_COV_SOURCES) dv/mk/coverage.mk
	$(cov_build)

# Pinite-MDP builds: the top level at both sizes, and the tracker, training,
# table and register units alone for the cover points that the top level
# cannot drive. At the small size the tracker's select tree is a false loop for
# Verilator, because each node of one vector reads two others, so the warning
# is waived there.
MDP_COV_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f dv/tb_mdp/*.sv dv/tb_mdp/*.svh dv/tb_mdp/*.f \
  dv/sva/*.sv dv/unit/mtrk/* dv/unit/mtrn/* dv/unit/mtab/* dv/unit/mcsr/* dv/cov/coverage.vlt)
MDP_COV_BUILDS := mdp mdp_small mdp_mtrk mdp_mtrn mdp_mtab mdp_mcsr
mdp_COV_ARGS := -f dv/tb_mdp/tb.f --top-module tb_mdp_top
mdp_small_COV_ARGS = $(mdp_COV_ARGS) $(addprefix -G,$(MDP_TB_SMALL)) -Wno-UNOPTFLAT
mdp_mtrk_COV_ARGS := -f dv/unit/mtrk/tb.f --top-module tb_mtrk
mdp_mtrn_COV_ARGS := -f dv/unit/mtrn/tb.f --top-module tb_mtrn
mdp_mtab_COV_ARGS := +incdir+rtl -f dv/unit/mtab/tb.f --top-module tb_mtab
mdp_mcsr_COV_ARGS = +incdir+rtl $(MCSR_FILES) --top-module tb_pn_mcsr

$(foreach b,$(MDP_COV_BUILDS),$(COV)/obj_$(b)/vtb): $(COV)/obj_%/vtb: $(MDP_COV_SOURCES) dv/mk/coverage.mk
	$(cov_build)

# RUNS
# build:test:seed
COV_RUNS := \
  top:smoke:1 top:random_mix:2 top:random_mix:41 top:random_recovery:3 top:random_start:25 \
  top:slot0_taken:1 top:y_zero:5 top:neg_min:6 top:theta_edge:7 top:saturate:8 top:same_weight:9 \
  top:dual_misp:10 top:res_consecutive:11 top:res_commit:12 top:redirect_flush:13 \
  top:redirect_noreq:14 top:ring_full_redirect:15 top:ring_full_flush:16 top:flush_commit2:17 \
  top:redirect_train_row:18 top:squash_after:19 top:uq_full:20 top:ctrl_midtraffic:21 \
  top:reset_midtraffic:22 top:apb_regs:23 top:one_block_loop:31 top:stale_events:32 \
  top:reset_held_commit:34 top:reset_held_commit2:35 top:status_sweep_end:36 top:sqa_commit:37 \
  top:reset_held_events:39 top:flush_held_commit:40 \
  top_small:random_mix:26 top_small:random_recovery:27 top_small:ring_full_redirect:28 \
  top_small:uq_full:29 top_small:dual_misp:30 top_small:reset_held_commit:38 \
  csr:csr:1 csr:csr_random_start:7 csr_small:csr:3

# Pinite-ITP runs, the random ones and then each directed run that adds
# points. The unit testbenches run one test and ignore +TEST.
ITP_COV_RUNS := \
  itp:random_mix:102 itp:random_recovery:105 itp:random_start:141 itp:ctr_u_limits:115 \
  itp:inflight_same:116 itp:first_cycle:120 itp:reset_midtraffic:119 itp:apb_regs:118 \
  itp:commit_order:123 itp:stall_counter_write:124 \
  itp_small:random_mix:131 itp_small:random_recovery:133 itp_small:alloc_u_full:134 \
  itab_small:unit:2 iupd:unit:1

# Pinite-MDP runs, with the tests and seeds of the simulator runs.
MDP_COV_RUNS := \
  mdp:random_mix:302 mdp:random_mix:303 mdp:random_mix:304 mdp:random_mix:305 \
  mdp:squash:311 mdp:reset_traffic:312 mdp:clear_log2:313 mdp:clear_in_training:314 \
  mdp:enable_pending:315 mdp:group_one_set:321 mdp:chain:322 mdp:issue_race:323 \
  mdp:vio_entries:324 mdp:vio_back_to_back:325 mdp:sweep_vio:326 mdp:log2_traffic:327 \
  mdp:enable_traffic:328 mdp:apb_regs:329 mdp:counters:330 mdp:squash_flush:331 mdp:issue_squash_race:332 \
  mdp:log2_at_interval:333 mdp:random_start:351 mdp:random_start:352 \
  mdp_small:random_mix:341 mdp_small:random_mix:342 mdp_small:random_mix:343 mdp_small:squash:344 \
  mdp_small:reset_traffic:345 \
  mdp_mtrk:unit:1 mdp_mtrn:unit:1 mdp_mtab:unit:1 mdp_mcsr:unit:1

cov_field = $(word $(2),$(subst :, ,$(1)))

# A test named *random_start also starts every variable from a random value.
# The register unit's testbench runs one test and ignores +TEST.
define cov_run
$(2)/$(subst :,.,$(1)).dat: $(COV)/obj_$(call cov_field,$(1),1)/vtb
	@mkdir -p $$(@D)
	@rm -f $$@ $$(@:.dat=.failed)
	@if $$< +TEST=$(call cov_field,$(1),2) +verilator+seed+$(call cov_field,$(1),3) \
	  $(if $(filter %random_start,$(call cov_field,$(1),2)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$$@ > $$(@:.dat=.log) 2>&1 && grep -q '^TEST PASSED' $$(@:.dat=.log); then \
	  echo "PASS     $(1)"; else echo "FAIL     $(1)"; touch $$(@:.dat=.failed); fi
endef
$(foreach r,$(COV_RUNS),$(eval $(call cov_run,$(r),$(COV)/run)))
$(foreach r,$(ITP_COV_RUNS),$(eval $(call cov_run,$(r),$(COV)/itp/run)))
$(foreach r,$(MDP_COV_RUNS),$(eval $(call cov_run,$(r),$(COV)/mdp/run)))

.PHONY: coverage cov_runs
cov_runs: $(foreach r,$(COV_RUNS),$(COV)/run/$(subst :,.,$(r)).dat) \
  $(foreach r,$(ITP_COV_RUNS),$(COV)/itp/run/$(subst :,.,$(r)).dat) \
  $(foreach r,$(MDP_COV_RUNS),$(COV)/mdp/run/$(subst :,.,$(r)).dat)

# A failed run fails the target, because its coverage may be cut short.
# The blocks are merged and reported apart, because they share the reset
# synchronizer and the RAM wrapper. The Pinite-ITP and Pinite-MDP files go to
# $(COV)/itp and $(COV)/mdp. Pinite-MDP also fails on a missed cover point that
# dv/cov/exclusions.txt does not waive.
coverage:
	@rm -rf $(COV)/run $(COV)/annotated $(COV)/itp $(COV)/mdp
	@$(MAKE) --no-print-directory $(foreach b,$(COV_BUILDS) $(ITP_COV_BUILDS) $(MDP_COV_BUILDS),$(COV)/obj_$(b)/vtb)
	@$(MAKE) --no-print-directory -j $(COV_JOBS) cov_runs
	@verilator_coverage --write $(COV)/merged.dat $(COV)/run/*.dat
	@verilator_coverage --annotate $(COV)/annotated --annotate-all --annotate-min 1 \
	  $(COV)/merged.dat > $(COV)/annotate.log
	@verilator_coverage --write $(COV)/itp/merged.dat $(COV)/itp/run/*.dat
	@verilator_coverage --annotate $(COV)/itp/annotated --annotate-all --annotate-min 1 \
	  $(COV)/itp/merged.dat > $(COV)/itp/annotate.log
	@verilator_coverage --write $(COV)/mdp/merged.dat $(COV)/mdp/run/*.dat
	@verilator_coverage --annotate $(COV)/mdp/annotated --annotate-all --annotate-min 1 \
	  $(COV)/mdp/merged.dat > $(COV)/mdp/annotate.log
	@python3 dv/cov/report.py $(COV)/merged.dat --goal $(COV_GOAL) --logs $(COV)/run \
	  --missed $(COV)/missed.txt > $(COV)/report.txt; rc=$$?; \
	python3 dv/cov/report.py $(COV)/itp/merged.dat --block itp --goal $(COV_GOAL) --logs $(COV)/itp/run \
	  --missed $(COV)/itp/missed.txt > $(COV)/itp/report.txt; rc_itp=$$?; \
	python3 dv/cov/report.py $(COV)/mdp/merged.dat --block mdp --goal $(COV_GOAL) --logs $(COV)/mdp/run \
	  --missed $(COV)/mdp/missed.txt --require-covers > $(COV)/mdp/report.txt; rc_mdp=$$?; \
	echo "Pinite-BPU"; cat $(COV)/report.txt; \
	echo; echo "Pinite-ITP"; cat $(COV)/itp/report.txt; \
	echo; echo "Pinite-MDP"; cat $(COV)/mdp/report.txt; \
	failed=$$(ls $(COV)/run/*.failed $(COV)/itp/run/*.failed $(COV)/mdp/run/*.failed 2>/dev/null); \
	[ -z "$$failed" ] || echo "failed runs, see their logs: $${failed//.failed/.log}"; \
	[ $$rc -eq 0 ] && [ $$rc_itp -eq 0 ] && [ $$rc_mdp -eq 0 ] && [ -z "$$failed" ]

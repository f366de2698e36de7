# SEEDS
# make test runs the random tests on the extra seeds below as well, and make
# seeds runs seeds SEED_FIRST to SEEDS of each. A failing seed stays in CI_SEEDS
# as <test>_s<seed>_KNOWN_FAIL until it is fixed.
SEED_TESTS := random_mix random_recovery random_start random_mix_small random_recovery_small
CI_SEEDS := 101 102 103
SEEDS ?= 20
SEED_FIRST ?= 1

# Seeded test command
seed_cmd = $(if $(filter random_start,$(1)),$(call SIM_RANDOM_OF,pn_bpu,$(2)),$(SIM)) -f dv/tb/tb.f --top tb_top \
  --seed $(2) $(if $(filter %_small,$(1)),$(addprefix -G,$(or $(SMALL_TOP),$(SMALL)))) +TEST=$(patsubst %_small,%,$(1))

define seed_test
$(1)_s$(2)_CMD = $$(call seed_cmd,$(1),$(2))
endef

$(foreach t,$(SEED_TESTS),$(foreach s,$(CI_SEEDS),$(eval $(call seed_test,$(t),$(s)))$(eval TESTS += $(t)_s$(s))))

SEED_LIST := $(shell seq $(SEED_FIRST) $(SEEDS))
SEED_RUNS := $(foreach t,$(SEED_TESTS),$(foreach s,$(SEED_LIST),$(t)_s$(s)))
$(foreach t,$(SEED_TESTS),$(foreach s,$(filter-out $(CI_SEEDS),$(SEED_LIST)),$(eval $(call seed_test,$(t),$(s)))))

.PHONY: seeds
seeds: $(foreach r,$(SEED_RUNS),build/test/$(r).status)
	@pass=0; fail=0; \
	for r in $(SEED_RUNS); do \
	  s=$$(cut -d' ' -f1 build/test/$$r.status 2>/dev/null || echo MISSING); \
	  if [ "$$s" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); echo "failed: $$r ($$s, see build/test/$$r.log)"; fi; \
	done; \
	echo "seeds $(SEED_FIRST) to $(SEEDS) of $(SEED_TESTS): $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

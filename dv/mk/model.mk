# PROTOCOL MODELS
# Run by hand, outside CI. Each verifier uses two threads and must report no
# error, and a missing rumur fails the target.
MODEL_DIR := build/model
MODEL_NAMES := mdp_msg mdp_pipe
MODEL_THREADS ?= 2
RUMUR = rumur --threads $(MODEL_THREADS)
MODEL_CC = cc -O2 -mcx16

.PHONY: model model_tool
.PRECIOUS: $(MODEL_DIR)/%.c $(MODEL_DIR)/%.bin

model: $(foreach m,$(MODEL_NAMES),$(MODEL_DIR)/$(m).log)
	@for m in $(MODEL_NAMES); do \
	  printf '%-10s %s\n' $$m "$$(grep -E '^[[:space:]]*[0-9]+ states,' $(MODEL_DIR)/$$m.log | sed 's/^[[:space:]]*//')"; \
	done

model_tool:
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (apt package rumur)"; exit 1; }

$(MODEL_DIR)/%.c: dv/model/%.m | model_tool
	@mkdir -p $(@D)
	$(RUMUR) $< -o $@

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) -o $@ $< -lpthread

# The verifier exits with 1 on an error. The log is also searched, so that a
# trace is never taken for a pass.
$(MODEL_DIR)/%.log: $(MODEL_DIR)/%.bin FORCE | model_tool
	@echo "model: $*"
	@$< > $@.tmp 2>&1; status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@.tmp || grep -q 'error trace' $@.tmp; then \
	  grep -v '^[[:space:]]*thread [0-9]*:' $@.tmp | tail -n 200; \
	  mv $@.tmp $@.fail; echo "model: $* failed, trace in $@.fail"; exit 1; \
	fi; \
	mv $@.tmp $@

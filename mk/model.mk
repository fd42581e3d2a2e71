# Murphi models of the go-back-N protocol and the responder PSN pipeline

BUILD_DIR ?= build
MODEL_DIR := $(BUILD_DIR)/model
MODEL_NAMES := rc_gobackn rsp_pipeline
MODEL_TIMEOUT ?= 300
MODEL_CC ?= cc
MODEL_RUMUR_FLAGS := --deadlock-detection stuck --pack-state off --set-capacity 268435456

.PHONY: model $(addprefix model-,$(MODEL_NAMES))

model: $(addprefix model-,$(MODEL_NAMES))

# A verifier that reports an error, fails a cover or liveness property, or
# runs past the time limit fails the target.
$(addprefix model-,$(MODEL_NAMES)): model-%: model/%.m
	@command -v rumur >/dev/null || { echo "model: rumur not found" >&2; exit 1; }
	@command -v $(MODEL_CC) >/dev/null || { echo "model: $(MODEL_CC) not found" >&2; exit 1; }
	@command -v timeout >/dev/null || { echo "model: timeout not found" >&2; exit 1; }
	@mkdir -p $(MODEL_DIR)
	rumur $(MODEL_RUMUR_FLAGS) --output $(MODEL_DIR)/$*.c $<
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || \
	  { tail -40 $(MODEL_DIR)/$*.log; echo "model: $* failed or timed out" >&2; exit 1; }
	@grep -q "No error found" $(MODEL_DIR)/$*.log || { echo "model: $* gave no verdict" >&2; exit 1; }
	@grep -E "states, .* rules fired" $(MODEL_DIR)/$*.log

# SymbiYosys proofs of the wrapped PSN comparison and the context line lock

BUILD_DIR ?= build
FORMAL_DIR := $(abspath $(BUILD_DIR))/formal
FORMAL_NAMES := cps_psn_cmp cps_ctx_lock
FORMAL_TASKS := prove cover
FORMAL_TIMEOUT ?= 1200
FORMAL_TOOLS := sby yosys yosys-abc yices timeout $(SIM_TOOL)

# sby resolves the [files] paths from its working folder, so it runs in
# formal/. A failed or undecided task exits non-zero, and the PASS line is
# checked as well.
define formal_rule
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2): formal-tools
	@mkdir -p $(FORMAL_DIR)
	cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$(1)-$(2) $(1).sby $(2)
	@grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$(1)-$(2)/logfile.txt || \
	  { echo "formal: $(1) $(2) did not pass" >&2; exit 1; }
endef

$(foreach name,$(FORMAL_NAMES),$(foreach task,$(FORMAL_TASKS),$(eval $(call formal_rule,$(name),$(task)))))

.PHONY: formal formal-tools
formal: $(foreach name,$(FORMAL_NAMES),$(addprefix formal-$(name)-,$(FORMAL_TASKS))) test-sva-formal

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "formal: $$tool not found" >&2; exit 1; }; \
	done

tools-check: formal-tools

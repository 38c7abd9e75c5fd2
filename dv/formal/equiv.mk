# ============================================================================
# equiv.mk : mutant equivalence proofs
# ============================================================================

EQUIV_DIR   := $(BUILD_DIR)/formal/equiv
EQUIV_TABLE := dv/formal/equiv.tsv
EQUIV_NAMES := $(shell tail -n +2 $(EQUIV_TABLE) | cut -f1)
EQUIV_JOBS  ?= 2

# Each row proves one waived mutant equivalent to the original unit in one
# variant, or shows that a killed control mutant fails the same proof.
.PHONY: formal-equiv
formal-equiv:
	@mkdir -p $(EQUIV_DIR)
	@printf '%s\n' $(EQUIV_NAMES) | xargs -P $(EQUIV_JOBS) -I{} \
	  bash dv/formal/equiv.sh {} $(EQUIV_DIR)/{} >$(EQUIV_DIR)/summary.txt 2>&1; \
	status=$$?; sort $(EQUIV_DIR)/summary.txt; \
	test -n "$(EQUIV_NAMES)" || { echo "FAIL equiv: no rows in $(EQUIV_TABLE)"; exit 1; }; \
	exit $$status

.PHONY: $(addprefix formal-equiv-,$(EQUIV_NAMES))
$(addprefix formal-equiv-,$(EQUIV_NAMES)): formal-equiv-%:
	@bash dv/formal/equiv.sh $* $(EQUIV_DIR)/$*

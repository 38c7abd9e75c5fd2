# ============================================================================
# lock.mk : lock table proofs
# ============================================================================

LOCK_FORMAL_DIR := $(BUILD_DIR)/lock/formal
LOCK_FORMAL_SBY := dv/formal/hic_lock.sby
LOCK_FORMAL_DEPS := $(LOCK_FORMAL_SBY) dv/formal/hic_lock_fv.sv rtl/hic_defs.vh \
                    rtl/hic_prefix_or.v rtl/hic_rr_arb.v rtl/hic_ram_1r1w.v \
                    rtl/hic_lock_table.v rtl/hic_lock_hold.v
LOCK_FORMAL_TASKS := table dirty hold deadline

# The table, dirty and hold tasks are unbounded proofs (abc pdr). The
# deadline task is bounded, and its depth is set in the .sby file. A task
# that fails, times out or ends without a PASS status fails the target.
.PHONY: formal-lock
formal-lock: $(LOCK_FORMAL_DEPS)
	@mkdir -p $(LOCK_FORMAL_DIR)
	@status=0; \
	for task in $(LOCK_FORMAL_TASKS); do \
	  timeout 1800 sby -f -d $(LOCK_FORMAL_DIR)/$$task $(LOCK_FORMAL_SBY) $$task \
	    > $(LOCK_FORMAL_DIR)/$$task.log 2>&1; \
	  if grep -q "DONE (PASS" $(LOCK_FORMAL_DIR)/$$task.log; then \
	    echo "PASS formal hic_lock_$$task$$(sed -n 's/^'$$task': *depth */ depth=/p' $(LOCK_FORMAL_SBY))"; \
	  else \
	    echo "FAIL formal hic_lock_$$task, see $(LOCK_FORMAL_DIR)/$$task.log"; status=1; \
	  fi; \
	done; \
	exit $$status

# ============================================================================
# formal.mk : allocator proofs
# ============================================================================

ALLOC_FORMAL_DIR  := $(BUILD_DIR)/alloc/formal
ALLOC_FORMAL_SBY  := dv/formal/hic_alloc.sby
ALLOC_FORMAL_DEPS := $(ALLOC_FORMAL_SBY) dv/formal/hic_alloc_fv.sv rtl/hic_defs.vh \
                     rtl/hic_fifo.v rtl/hic_prefix_or.v rtl/hic_rr_arb.v \
                     rtl/hic_alloc_engine.v rtl/hic_alloc.v
ALLOC_FORMAL_TASKS := bmc

# The proof is bounded, and its depth is set in the .sby file. A task that
# fails, times out or ends without a PASS status fails the target.
.PHONY: formal-alloc
formal-alloc: $(ALLOC_FORMAL_DEPS)
	@mkdir -p $(ALLOC_FORMAL_DIR)
	@status=0; \
	for task in $(ALLOC_FORMAL_TASKS); do \
	  timeout 3600 sby -f -d $(ALLOC_FORMAL_DIR)/$$task $(ALLOC_FORMAL_SBY) $$task \
	    > $(ALLOC_FORMAL_DIR)/$$task.log 2>&1; \
	  if grep -q "DONE (PASS" $(ALLOC_FORMAL_DIR)/$$task.log; then \
	    echo "PASS formal hic_alloc_$$task depth=$$(sed -n 's/^'$$task': *depth *//p' $(ALLOC_FORMAL_SBY))"; \
	  else \
	    echo "FAIL formal hic_alloc_$$task, see $(ALLOC_FORMAL_DIR)/$$task.log"; status=1; \
	  fi; \
	done; \
	exit $$status

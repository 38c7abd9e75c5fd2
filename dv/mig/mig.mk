# ============================================================================
# mig.mk : migration engine unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
MIG_DIR        := dv/mig
MIG_BUILD      := $(BUILD_DIR)/mig_tb
MIG_VERILATOR  ?= verilator
MIG_JOBS       ?= 4
MIG_BUILD_JOBS ?= 2
MIG_TIMEOUT    ?= 300

UNIT_TESTS     += test-mig

# Every run is a test name and its fixed seed
MIG_RUNS := smoke:1 smoke:2 smoke:3 promote_err:1 promote_err:2 read_retry:1 malformed:1 \
            malformed:2 demote_zero:1 demote_incomp:1 demote_nospace:1 demote_incomp_nospace:1 \
            commit_miss:1 commit_wait:1 commit_wait:2 dj_merge:1 dj_merge:2 dj_burst:1 dj_join:1 dj_join:2 walker_locked:1 walker_locked:2 \
            frame_bound:1 demote_pinned:1 demote_pinned:2 demote_abort:1 demote_abort:2 \
            evacuate_left:1 evacuate_left:2 acquire_reuse:1 acquire_reuse:2 \
            record_wait:1 record_wait:2 demote_disabled:1

MIG_COMMON   := hic_secded_check hic_secded_enc hic_secded_dec hic_entry_enc hic_entry_dec hic_fifo hic_fifo_ram \
                hic_prefix_or hic_prio_enc hic_rr_arb hic_ram_sp hic_ram_1r1w hic_heat_decay
MIG_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(MIG_COMMON))) \
                $(wildcard $(RTL_DIR)/hic_mig*.v)
MIG_CHECKERS := dv/chk/hic_mig_chk.sv dv/chk/hic_mig_copy_chk.sv dv/chk/hic_mig_copy_line_chk.sv \
                dv/chk/hic_mig_copy_task_chk.sv dv/chk/hic_mig_copy_write_chk.sv \
                dv/chk/hic_fifo_chk.sv dv/chk/hic_fifo_ram_chk.sv dv/chk/hic_rr_arb_chk.sv
MIG_SOURCES  := $(MIG_DIR)/hic_mig_tb_top.sv
MIG_DEPS     := $(MIG_SOURCES) $(MIG_RTL) $(RTL_DIR)/hic_defs.vh $(RTL_DIR)/macro.f \
                $(MIG_CHECKERS) $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and logic on purpose
#   BLKANDNBLK, BLKSEQ       neighbour models shared with the test tasks are
#                            written with blocking assignments in clocked blocks
MIG_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

MIG_VFLAGS := --binary --timing --assert -j $(MIG_BUILD_JOBS) --timescale 1ps/1ps \
              --x-assign unique --x-initial unique \
              --top-module hic_mig_tb_top +incdir+$(RTL_DIR) -I$(MIG_DIR) \
              $(MIG_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

# The error limit is raised so that a run ends with its own result, and any
# %Error in the log still fails the test.
MIG_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(MIG_BUILD)/Vhic_mig_tb_top: $(MIG_DEPS)
	@mkdir -p $(MIG_BUILD)
	$(MIG_VERILATOR) $(MIG_VFLAGS) --Mdir $(MIG_BUILD) -o Vhic_mig_tb_top \
	  -f $(RTL_DIR)/macro.f $(MIG_RTL) $(MIG_CHECKERS) $(MIG_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-mig
test-mig:
	@mkdir -p $(MIG_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(MIG_BUILD)/Vhic_mig_tb_top \
	    > $(MIG_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(MIG_BUILD)/log/build.log; \
	  echo "FAIL mig build, see $(MIG_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(MIG_RUNS) | xargs -P $(MIG_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(MIG_TIMEOUT) $(MIG_BUILD)/Vhic_mig_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(MIG_RUN_FLAGS) \
	     > $(MIG_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(MIG_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(MIG_BUILD)/log/$$test.$$seed.log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL mig $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL mig $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

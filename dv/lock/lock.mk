# ============================================================================
# lock.mk : lock table builds of the top-level testbench
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
LOCK_BUILD     := $(BUILD_DIR)/lock
LOCK_TB_BUILD  := $(LOCK_BUILD)/tb
LOCK_TB_JOBS   ?= 2

# The lock table keeps the top-level tests of its landing in its own build
# folder, with the build lines of the top-level testbench and fewer jobs.
LOCK_TB_VFLAGS = $(subst -j $(TB_BUILD_JOBS) ,-j $(LOCK_TB_JOBS) ,$(TB_VFLAGS))
LOCK_TOP_TESTS := smoke page_states

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
$(LOCK_TB_BUILD)/n/hic_ref.o: $(TB_REF_DIR)/hic_ref.c $(TB_REF_DIR)/hic_ref.h
	@mkdir -p $(@D)
	$(TB_CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(TB_VLT_ROOT)/include/vltstd \
	  -c $< -o $@

# The model links after the Verilated archive, as in the top-level build.
$(LOCK_TB_BUILD)/n/Vhic_tb_top: $(TB_DEPS) $(LOCK_TB_BUILD)/n/hic_ref.o
	@mkdir -p $(@D)
	$(TB_VERILATOR) $(LOCK_TB_VFLAGS) --Mdir $(LOCK_TB_BUILD)/n -o Vhic_tb_top \
	  -f rtl/hic_n.f -f rtl/macro.f $(wildcard dv/chk/*.sv) \
	  $(TB_SOURCES) -LDFLAGS "$(abspath $(LOCK_TB_BUILD)/n/hic_ref.o) Vhic_tb_top__ALL.a -llz4"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line fails, and so does a PASS in a log that holds a
# failed assertion.
$(foreach t,$(LOCK_TOP_TESTS),$(eval .PHONY: test-lock-top-n-$(t)))
$(foreach t,$(LOCK_TOP_TESTS),$(eval test-lock-top-n-$(t): $(LOCK_TB_BUILD)/n/Vhic_tb_top ; \
	@mkdir -p $(LOCK_TB_BUILD)/n/log; \
	log=$(LOCK_TB_BUILD)/n/log/$(t).log; \
	timeout 600 $(LOCK_TB_BUILD)/n/Vhic_tb_top +test=$(t) $$(TB_RUN_FLAGS) > $$$$log 2>&1; \
	result=$$$$(grep -m1 -E "^(PASS|FAIL) " $$$$log); \
	asserts=$$$$(grep -c "%Error" $$$$log); \
	if [ -z "$$$$result" ]; then echo "FAIL hic_top_n $(t) no result, see $$$$log"; exit 1; \
	elif [ "$$$$asserts" -gt 0 ]; then \
	  echo "FAIL hic_top_n $(t) assertions=$$$$asserts, see $$$$log"; exit 1; \
	else echo "$$$$result"; echo "$$$$result" | grep -q "^PASS"; fi))

.PHONY: test-lock-top
test-lock-top: $(addprefix test-lock-top-n-,$(LOCK_TOP_TESTS))

# ----------------------------------------------------------------------------
# Unit testbench
# ----------------------------------------------------------------------------
LOCK_UNIT_BUILD := $(LOCK_BUILD)/unit
LOCK_UNIT_RTL   := $(addprefix $(RTL_DIR)/,hic_prefix_or.v hic_prio_enc.v hic_rr_arb.v hic_fifo.v hic_ram_1r1w.v \
                     hic_lock_table.v hic_lock_hold.v hic_lock_grace.v hic_lock_merge.v hic_lock_lane.v hic_heat_decay.v \
                     hic_lock.v)
LOCK_UNIT_CHK   := dv/chk/hic_lock_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
LOCK_UNIT_DEPS  := dv/lock/hic_lock_tb.sv $(LOCK_UNIT_RTL) $(LOCK_UNIT_CHK) $(RTL_DIR)/hic_defs.vh \
                   $(RTL_DIR)/macro.f $(wildcard $(RTL_DIR)/macro/*.v)

UNIT_TESTS      += test-lock

# Warnings waived for the testbench build:
#   BLKANDNBLK, BLKSEQ  the pipeline model and the event lists are testbench
#                       state shared with the test tasks
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and vectors
LOCK_UNIT_VFLAGS := --binary --timing --assert -j $(LOCK_TB_JOBS) --timescale 1ps/1ps \
                    --x-assign unique --x-initial unique --top-module hic_lock_tb \
                    +incdir+$(RTL_DIR) -Wno-BLKANDNBLK -Wno-BLKSEQ -Wno-WIDTHTRUNC \
                    -Wno-WIDTHEXPAND -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

$(LOCK_UNIT_BUILD)/Vhic_lock_tb: $(LOCK_UNIT_DEPS)
	@mkdir -p $(LOCK_UNIT_BUILD)
	verilator $(LOCK_UNIT_VFLAGS) --Mdir $(LOCK_UNIT_BUILD) -o Vhic_lock_tb \
	  -f $(RTL_DIR)/macro.f $(LOCK_UNIT_RTL) $(LOCK_UNIT_CHK) dv/lock/hic_lock_tb.sv

# A run without a PASS line fails, and so does a PASS in a log that holds a
# failed assertion.
.PHONY: test-lock
test-lock:
	@mkdir -p $(LOCK_UNIT_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(LOCK_UNIT_BUILD)/Vhic_lock_tb \
	    > $(LOCK_UNIT_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(LOCK_UNIT_BUILD)/log/build.log; \
	  echo "FAIL lock build, see $(LOCK_UNIT_BUILD)/log/build.log"; exit 1; fi
	@log=$(LOCK_UNIT_BUILD)/log/directed.log; \
	timeout 300 $(LOCK_UNIT_BUILD)/Vhic_lock_tb +test=directed +verilator+rand+reset+2 \
	  +verilator+seed+1 +verilator+error+limit+1000 > $$log 2>&1; \
	if grep -q '%Error' $$log; then \
	  grep -m3 '%Error' $$log; \
	  echo "FAIL lock directed seed=1 $$(grep -c '%Error' $$log) assertion errors"; exit 1; \
	elif grep -q '^PASS' $$log; then grep '^PASS' $$log; \
	else grep '^FAIL' $$log || echo "FAIL lock directed seed=1 no result, see $$log"; exit 1; fi

# ============================================================================
# alloc.mk : allocator unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
AL_DIR        := dv/alloc
AL_BUILD      := $(BUILD_DIR)/alloc
AL_VERILATOR  ?= verilator
AL_JOBS       ?= 2
AL_TIMEOUT    ?= 600

UNIT_TESTS    += test-alloc

# Every run is a test name and its fixed seed
AL_RUNS := cold_order:1 exhaust:1 free_refill:1 shrink:1 shrink:2 grow:1 far:1 exclude:1 \
           exclude_line:1 exclude_free:1 reserve:1 demand:1 ops:1 errors:1 random:1 random:2 random:3 reset:1 reset:2 \
           count_scan:1 count_scan:2 far_loaded:1 far_loaded:2

AL_RTL      := $(addprefix $(RTL_DIR)/,hic_fifo.v hic_prefix_or.v hic_rr_arb.v \
               hic_alloc_engine.v hic_alloc.v hic_meta_mux.v)
AL_CHECKERS := dv/chk/hic_alloc_chk.sv dv/chk/hic_meta_mux_chk.sv dv/chk/hic_fifo_chk.sv \
               dv/chk/hic_rr_arb_chk.sv
AL_SOURCES  := $(AL_DIR)/hic_alloc_tb_top.sv
AL_DEPS     := $(AL_SOURCES) $(AL_DIR)/hic_alloc_tb_tests.svh $(AL_RTL) $(RTL_DIR)/hic_defs.vh \
               $(AL_CHECKERS)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and longint on purpose
#   BLKANDNBLK, BLKSEQ       testbench state shared with the test tasks is
#                            written with blocking assignments in clocked blocks
AL_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

# The fast path stays at -O1, where the other unit testbenches use -O0,
# because these runs took twenty times as long at -O0.
AL_VFLAGS := --binary --timing --assert -j 2 --timescale 1ps/1ps \
             --x-assign unique --x-initial unique \
             --top-module hic_alloc_tb_top +incdir+$(RTL_DIR) -I$(AL_DIR) \
             $(AL_WAIVERS) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
AL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(AL_BUILD)/Vhic_alloc_tb_top: $(AL_DEPS)
	@mkdir -p $(AL_BUILD)
	$(AL_VERILATOR) $(AL_VFLAGS) --Mdir $(AL_BUILD) -o Vhic_alloc_tb_top \
	  $(AL_RTL) $(AL_CHECKERS) $(AL_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-alloc
test-alloc:
	@mkdir -p $(AL_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(AL_BUILD)/Vhic_alloc_tb_top \
	    > $(AL_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(AL_BUILD)/log/build.log; \
	  echo "FAIL alloc build, see $(AL_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(AL_RUNS) | xargs -P $(AL_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(AL_TIMEOUT) $(AL_BUILD)/Vhic_alloc_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(AL_RUN_FLAGS) \
	     > $(AL_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(AL_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(AL_BUILD)/log/$$test.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL alloc $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL alloc $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Arbiter migration class
# ----------------------------------------------------------------------------
# The migration class of hic_arb runs under saturated demand on every lane,
# with the arbiter checker bound, and the issue order of the metadata and
# migration classes beside it.
UNIT_TESTS    += test-arb-mig

AM_RTL      := $(addprefix $(RTL_DIR)/,hic_fifo.v hic_prefix_or.v hic_rr_arb.v hic_prio_enc.v \
               hic_ram_1r1w.v hic_arb_credit.v hic_arb_port.v hic_arb.v)
AM_CHECKERS := dv/chk/hic_arb_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
AM_SOURCES  := $(AL_DIR)/hic_arb_mig_tb.sv
AM_RUNS     := migration:1 migration:2 issue_order:1

$(AL_BUILD)/arb/Vhic_arb_mig_tb: $(AM_SOURCES) $(AM_RTL) $(AM_CHECKERS) $(RTL_DIR)/hic_defs.vh \
    $(RTL_DIR)/macro.f $(wildcard $(RTL_DIR)/macro/*.v)
	@mkdir -p $(AL_BUILD)/arb
	$(AL_VERILATOR) $(subst hic_alloc_tb_top,hic_arb_mig_tb,$(AL_VFLAGS)) \
	  --Mdir $(AL_BUILD)/arb -o Vhic_arb_mig_tb -f $(RTL_DIR)/macro.f $(AM_RTL) $(AM_CHECKERS) \
	  $(AM_SOURCES)

.PHONY: test-arb-mig
test-arb-mig:
	@mkdir -p $(AL_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(AL_BUILD)/arb/Vhic_arb_mig_tb \
	    > $(AL_BUILD)/log/arb_build.log 2>&1; then \
	  tail -n 20 $(AL_BUILD)/log/arb_build.log; \
	  echo "FAIL arb build, see $(AL_BUILD)/log/arb_build.log"; exit 1; fi
	@status=0; \
	for run in $(AM_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(AL_BUILD)/log/arb_$$test.$$seed.log; \
	  timeout $(AL_TIMEOUT) $(AL_BUILD)/arb/Vhic_arb_mig_tb +test=$$test +seed=$$seed \
	    +verilator+seed+$$seed $(AL_RUN_FLAGS) > $$log 2>&1; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL arb $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL arb $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

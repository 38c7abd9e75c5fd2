# ============================================================================
# mcache.mk : metadata cache unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
MC_DIR        := dv/mcache
MC_BUILD      := $(BUILD_DIR)/mcache_tb
MC_VERILATOR  ?= verilator
MC_JOBS       ?= 8
MC_BUILD_JOBS ?= 0
MC_TIMEOUT    ?= 300

UNIT_TESTS    += test-mcache

# Every run is a test name and its fixed seed
MC_RUNS := hit_fill:1 miss_merge:1 mshr_full:1 evict:1 ecc_single:1 ecc_double:1 exokay:1 \
           fill_err:1 wb_retry:1 wb_error:1 pinned:1 wbuf:1 random:1 random:2 \
           random:3 reset:1 reset:2 mc_bank_forward:1 mc_bank_forward:2 op_miss:1 init:1 \
           flush:1 replay:1 dirty_victim:1 sram_error:1 sram_error:2 wbuf_stuck:1 \
           fill_protect:1

# Runs on the cache sizes of the reduced block (Interface Specification,
# Section 2.6), built beside the default build
MC_REDUCED_PARAMS := MC_SETS=32 MC_MSHRS=4 MC_WBUF=4
MC_REDUCED_BUILD  := $(BUILD_DIR)/mcache_tb_reduced
MC_REDUCED_RUNS   := wbuf_stuck:1 fill_protect:1 fill_protect:2

MC_COMMON   := hic_secded_check hic_secded_enc hic_secded_dec hic_entry_enc hic_entry_dec hic_fifo hic_prefix_or \
               hic_prio_enc hic_rr_arb hic_ram_sp hic_ram_1r1w
MC_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(MC_COMMON))) \
               $(wildcard $(RTL_DIR)/hic_mcache*.v)
MC_CHECKERS := dv/chk/hic_mcache_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
MC_SOURCES  := $(MC_DIR)/hic_mc_tb_pkg.sv $(MC_DIR)/hic_mc_tb_top.sv
MC_DEPS     := $(MC_SOURCES) $(MC_DIR)/hic_mc_tb_tests.svh $(MC_DIR)/hic_mc_tb_lock.svh $(MC_RTL) $(RTL_DIR)/hic_defs.vh \
               $(RTL_DIR)/macro.f $(MC_CHECKERS) $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and longint on purpose
#   BLKANDNBLK, BLKSEQ       testbench state shared with the test tasks is
#                            written with blocking assignments in clocked blocks
MC_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

MC_VFLAGS := --binary --timing --assert -j $(MC_BUILD_JOBS) --timescale 1ps/1ps \
             --x-assign unique --x-initial unique \
             --top-module hic_mc_tb_top +incdir+$(RTL_DIR) -I$(MC_DIR) +define+HIC_SIM_HOOKS \
             $(MC_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
MC_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(MC_BUILD)/Vhic_mc_tb_top: $(MC_DEPS)
	@mkdir -p $(MC_BUILD)
	$(MC_VERILATOR) $(MC_VFLAGS) --Mdir $(MC_BUILD) -o Vhic_mc_tb_top \
	  -f $(RTL_DIR)/macro.f $(MC_RTL) $(MC_CHECKERS) $(MC_SOURCES)

$(MC_REDUCED_BUILD)/Vhic_mc_tb_top: $(MC_DEPS)
	@mkdir -p $(MC_REDUCED_BUILD)
	$(MC_VERILATOR) $(MC_VFLAGS) $(addprefix -G,$(MC_REDUCED_PARAMS)) --Mdir $(MC_REDUCED_BUILD) \
	  -o Vhic_mc_tb_top -f $(RTL_DIR)/macro.f $(MC_RTL) $(MC_CHECKERS) $(MC_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
# mc_runs runs the list $(2) on the build in folder $(1), named $(3).
define mc_runs
	@mkdir -p $(1)/log
	@if ! $(MAKE) --no-print-directory $(1)/Vhic_mc_tb_top \
	    > $(1)/log/build.log 2>&1; then \
	  tail -n 20 $(1)/log/build.log; \
	  echo "FAIL $(3) build, see $(1)/log/build.log"; exit 1; fi
	@printf '%s\n' $(2) | xargs -P $(MC_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(MC_TIMEOUT) $(1)/Vhic_mc_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(MC_RUN_FLAGS) \
	     > $(1)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(2); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(1)/log/$$test.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL $(3) $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL $(3) $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
endef

.PHONY: test-mcache test-mcache-default test-mcache-reduced
test-mcache: test-mcache-default test-mcache-reduced

test-mcache-default:
	$(call mc_runs,$(MC_BUILD),$(MC_RUNS),mcache)

test-mcache-reduced:
	$(call mc_runs,$(MC_REDUCED_BUILD),$(MC_REDUCED_RUNS),mcache_reduced)

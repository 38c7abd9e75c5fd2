# ============================================================================
# far.mk : far master unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
FAR_DIR        := dv/far
FAR_BUILD      := $(BUILD_DIR)/far_tb
FAR_VERILATOR  ?= verilator
FAR_JOBS       ?= 2
FAR_BUILD_JOBS ?= 2
FAR_TIMEOUT    ?= 300

UNIT_TESTS     += test-far

# Every run is a test name and its fixed seed
FAR_RUNS := smoke:1 random:1 random:2 random:3 errors:1 errors:2 reset:1 reset:2 b_stall:1 b_stall:2

FAR_COMMON   := hic_fifo hic_prefix_or hic_prio_enc hic_ram_1r1w
FAR_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(FAR_COMMON))) \
                $(RTL_DIR)/hic_far.v $(RTL_DIR)/hic_far_wd.v $(RTL_DIR)/hic_far_fr.v
FAR_CHECKERS := dv/chk/hic_far_chk.sv dv/chk/hic_fifo_chk.sv
FAR_SOURCES  := $(FAR_DIR)/hic_far_tb_top.sv
FAR_DEPS     := $(FAR_SOURCES) $(FAR_RTL) $(RTL_DIR)/hic_defs.vh $(FAR_CHECKERS) \
                $(RTL_DIR)/macro.f $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and logic on purpose
#   BLKANDNBLK, BLKSEQ       the far memory model and the request sources keep
#                            their state with blocking assignments in clocked blocks
#   MULTIDRIVEN              the reset step of the test body clears the request
#                            and model outputs that the cycle loop drives
FAR_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ -Wno-MULTIDRIVEN

FAR_VFLAGS := --binary --timing --assert -j $(FAR_BUILD_JOBS) --timescale 1ps/1ps \
              --x-assign unique --x-initial unique \
              --top-module hic_far_tb_top +incdir+$(RTL_DIR) -I$(FAR_DIR) \
              $(FAR_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

FAR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(FAR_BUILD)/Vhic_far_tb_top: $(FAR_DEPS)
	@mkdir -p $(FAR_BUILD)
	$(FAR_VERILATOR) $(FAR_VFLAGS) --Mdir $(FAR_BUILD) -o Vhic_far_tb_top \
	  -f $(RTL_DIR)/macro.f $(FAR_RTL) $(FAR_CHECKERS) $(FAR_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-far
test-far:
	@mkdir -p $(FAR_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(FAR_BUILD)/Vhic_far_tb_top \
	    > $(FAR_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(FAR_BUILD)/log/build.log; \
	  echo "FAIL far build, see $(FAR_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(FAR_RUNS) | xargs -P $(FAR_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(FAR_TIMEOUT) $(FAR_BUILD)/Vhic_far_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(FAR_RUN_FLAGS) \
	     > $(FAR_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(FAR_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(FAR_BUILD)/log/$$test.$$seed.log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL far $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL far $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Heat unit testbench, kept beside the far master because both units serve
# the far tier's policy
# ----------------------------------------------------------------------------
HEAT_BUILD    := $(BUILD_DIR)/heat_tb
HEAT_RUNS     := sweep:1 sweep:2 sweep:3 disabled:1 sampling:1 reset:1 reset:2 hot:1 hot:2

UNIT_TESTS    += test-heat

HEAT_COMMON   := hic_fifo hic_secded_dec hic_entry_dec hic_heat_decay hic_prefix_or \
                 hic_rr_arb
HEAT_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(HEAT_COMMON))) \
                 $(RTL_DIR)/hic_heat_queue.v $(RTL_DIR)/hic_heat.v
HEAT_CHECKERS := dv/chk/hic_heat_chk.sv dv/chk/hic_fifo_chk.sv
HEAT_SOURCES  := $(FAR_DIR)/hic_heat_tb_top.sv
HEAT_DEPS     := $(HEAT_SOURCES) $(HEAT_RTL) $(RTL_DIR)/hic_defs.vh $(HEAT_CHECKERS)

HEAT_VFLAGS := --binary --timing --assert -j $(FAR_BUILD_JOBS) --timescale 1ps/1ps \
               --x-assign unique --x-initial unique \
               --top-module hic_heat_tb_top +incdir+$(RTL_DIR) -I$(FAR_DIR) \
               $(FAR_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

$(HEAT_BUILD)/Vhic_heat_tb_top: $(HEAT_DEPS)
	@mkdir -p $(HEAT_BUILD)
	$(FAR_VERILATOR) $(HEAT_VFLAGS) --Mdir $(HEAT_BUILD) -o Vhic_heat_tb_top \
	  $(HEAT_RTL) $(HEAT_CHECKERS) $(HEAT_SOURCES)

.PHONY: test-heat
test-heat:
	@mkdir -p $(HEAT_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(HEAT_BUILD)/Vhic_heat_tb_top \
	    > $(HEAT_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(HEAT_BUILD)/log/build.log; \
	  echo "FAIL heat build, see $(HEAT_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(HEAT_RUNS) | xargs -P $(FAR_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(FAR_TIMEOUT) $(HEAT_BUILD)/Vhic_heat_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(FAR_RUN_FLAGS) \
	     > $(HEAT_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(HEAT_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(HEAT_BUILD)/log/$$test.$$seed.log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL heat $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL heat $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

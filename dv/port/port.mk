# ============================================================================
# port.mk : host read channel unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
PORT_DIR        := dv/port
PORT_BUILD      := $(BUILD_DIR)/port_tb
PORT_VERILATOR  ?= verilator
PORT_JOBS       ?= 2
PORT_BUILD_JOBS ?= 2
PORT_TIMEOUT    ?= 300

UNIT_TESTS      += test-port-rd

# Every run is a test name and its fixed seed
PORT_RUNS := random:1 random:2

PORT_RTL      := $(addprefix $(RTL_DIR)/,hic_prefix_or.v hic_prio_enc.v hic_rr_arb.v \
                 hic_ram_1r1w.v hic_port_dec.v hic_port_idq.v hic_port_cpl.v \
                 hic_port_rec.v hic_port_rbuf.v hic_port_rd.v)
PORT_CHECKERS := dv/chk/hic_rr_arb_chk.sv
PORT_SOURCES  := $(PORT_DIR)/hic_port_rd_tb.sv
PORT_DEPS     := $(PORT_SOURCES) $(PORT_RTL) $(RTL_DIR)/hic_defs.vh $(RTL_DIR)/macro.f \
                 $(PORT_CHECKERS) $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and logic on purpose
#   BLKANDNBLK, BLKSEQ       the lookup model shares its list with the
#                            completion driver through blocking assignments
PORT_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

PORT_VFLAGS := --binary --timing --assert -j $(PORT_BUILD_JOBS) --timescale 1ps/1ps \
               --x-assign unique --x-initial unique \
               --top-module hic_port_rd_tb +incdir+$(RTL_DIR) -I$(PORT_DIR) \
               $(PORT_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

# The error limit is raised so that a run ends with its own result, and any
# %Error in the log still fails the test.
PORT_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(PORT_BUILD)/Vhic_port_rd_tb: $(PORT_DEPS)
	@mkdir -p $(PORT_BUILD)
	$(PORT_VERILATOR) $(PORT_VFLAGS) --Mdir $(PORT_BUILD) -o Vhic_port_rd_tb \
	  -f $(RTL_DIR)/macro.f $(PORT_RTL) $(PORT_CHECKERS) $(PORT_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-port-rd
test-port-rd:
	@mkdir -p $(PORT_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(PORT_BUILD)/Vhic_port_rd_tb \
	    > $(PORT_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(PORT_BUILD)/log/build.log; \
	  echo "FAIL port_rd build, see $(PORT_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(PORT_RUNS) | xargs -P $(PORT_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(PORT_TIMEOUT) $(PORT_BUILD)/Vhic_port_rd_tb +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(PORT_RUN_FLAGS) \
	     > $(PORT_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(PORT_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(PORT_BUILD)/log/$$test.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL port_rd $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL port_rd $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

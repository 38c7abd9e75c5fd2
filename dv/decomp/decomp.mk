# ============================================================================
# decomp.mk : decompressor unit testbench build and tests
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
DX_DIR        := dv/decomp
DX_BUILD      := $(BUILD_DIR)/decomp
DX_VERILATOR  ?= verilator
DX_JOBS       ?= 2
DX_TIMEOUT    ?= 600

UNIT_TESTS    += test-decomp

# Every run is a test name and its fixed seed
DX_RUNS := lz4_default:1 lz4_default:2 lz4_hc:1 lz4_hc:2 text:1 offsets:1 long_literals:1 \
           back_to_back:1 backpressure:1 backpressure:2 malformed:1 demand_order:1 \
           raised_order:1 random:1 random:2 random:3 throughput:1 reset:1 reset:2

DX_COMMON   := hic_fifo hic_prefix_or hic_rr_arb hic_ram_1r1w
DX_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(DX_COMMON))) \
               $(wildcard $(RTL_DIR)/hic_decomp*.v)
DX_CHECKERS := dv/chk/hic_decomp_chk.sv dv/chk/hic_decomp_exec_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
DX_SOURCES  := $(DX_DIR)/hic_decomp_tb.sv
DX_DPI      := $(DX_DIR)/hic_decomp_dpi.c
DX_DEPS     := $(DX_SOURCES) $(DX_DIR)/hic_decomp_tb_tests.svh $(DX_DPI) $(DX_RTL) \
               $(RTL_DIR)/hic_defs.vh $(RTL_DIR)/macro.f $(DX_CHECKERS) \
               $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and longint on purpose
#   BLKANDNBLK, BLKSEQ       testbench state shared with the test tasks is
#                            written with blocking assignments in clocked blocks
#   UNUSEDSIGNAL             the checker takes every port of the unit
DX_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ -Wno-UNUSEDSIGNAL

DX_VFLAGS := --binary --timing --assert -j $(DX_JOBS) --timescale 1ps/1ps \
             --x-assign unique --x-initial unique \
             --top-module hic_decomp_tb +incdir+$(RTL_DIR) -I$(DX_DIR) \
             $(DX_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1 -LDFLAGS -llz4

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
DX_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
$(DX_BUILD)/Vhic_decomp_tb: $(DX_DEPS)
	@mkdir -p $(DX_BUILD)
	$(DX_VERILATOR) $(DX_VFLAGS) --Mdir $(DX_BUILD) -o Vhic_decomp_tb \
	  -f $(RTL_DIR)/macro.f $(DX_RTL) $(DX_CHECKERS) $(DX_SOURCES) $(abspath $(DX_DPI))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-decomp
test-decomp:
	@mkdir -p $(DX_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(DX_BUILD)/Vhic_decomp_tb \
	    > $(DX_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(DX_BUILD)/log/build.log; \
	  echo "FAIL decomp build, see $(DX_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(DX_RUNS) | xargs -P $(DX_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(DX_TIMEOUT) $(DX_BUILD)/Vhic_decomp_tb +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(DX_RUN_FLAGS) \
	     > $(DX_BUILD)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(DX_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(DX_BUILD)/log/$$test.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL decomp $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL decomp $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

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

# Every run is the port's RD_SLOTS, a test name and its fixed seed. Each
# RD_SLOTS has a build of its own, the default one in PORT_BUILD.
PORT_RUNS  := 64:random:1 64:random:2 64:long:1 16:random:1 16:long:1 16:long:2 2:long:1 \
              64:hazard:1 64:hazard:2 16:hazard:1
PORT_SIZES := $(sort $(foreach run,$(PORT_RUNS),$(word 1,$(subst :, ,$(run)))))
port_build = $(if $(filter 64,$(1)),$(PORT_BUILD),$(PORT_BUILD)_slots$(1))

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
define port_build_rule
$(call port_build,$(1))/Vhic_port_rd_tb: $(PORT_DEPS)
	@mkdir -p $(call port_build,$(1))
	$(PORT_VERILATOR) $(PORT_VFLAGS) --Mdir $(call port_build,$(1)) -o Vhic_port_rd_tb \
	  -GSLOTS=$(1) -f $(RTL_DIR)/macro.f $(PORT_RTL) $(PORT_CHECKERS) $(PORT_SOURCES)
endef
$(foreach size,$(PORT_SIZES),$(eval $(call port_build_rule,$(size))))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-port-rd
test-port-rd:
	@mkdir -p $(PORT_BUILD)/log
	@status=0; for size in $(PORT_SIZES); do \
	  build=$(PORT_BUILD)$$([ $$size = 64 ] || echo _slots$$size); \
	  if ! $(MAKE) --no-print-directory $$build/Vhic_port_rd_tb \
	      > $(PORT_BUILD)/log/build_$$size.log 2>&1; then \
	    tail -n 20 $(PORT_BUILD)/log/build_$$size.log; \
	    echo "FAIL port_rd build slots=$$size, see $(PORT_BUILD)/log/build_$$size.log"; \
	    status=1; fi; \
	done; exit $$status
	@printf '%s\n' $(PORT_RUNS) | xargs -P $(PORT_JOBS) -I{} sh -c \
	  'size=$${1%%:*}; rest=$${1#*:}; test=$${rest%%:*}; seed=$${rest##*:}; \
	   build=$(PORT_BUILD)$$([ $$size = 64 ] || echo _slots$$size); \
	   timeout $(PORT_TIMEOUT) $$build/Vhic_port_rd_tb +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(PORT_RUN_FLAGS) \
	     > $(PORT_BUILD)/log/$$test.slots$$size.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(PORT_RUNS); do \
	  size=$${run%%:*}; rest=$${run#*:}; test=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(PORT_BUILD)/log/$$test.slots$$size.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL port_rd $$test slots=$$size seed=$$seed $$(grep -c '%Error' $$log)" \
	      "assertion errors, first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || \
	      echo "FAIL port_rd $$test slots=$$size seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Write channel
# ----------------------------------------------------------------------------
# Every run is the port's WR_SLOTS, a test name and its fixed seed, as above.
UNIT_TESTS      += test-port-wr

PORT_WR_BUILD   := $(BUILD_DIR)/port_wr_tb
PORT_WR_RUNS    := 32:random:1 32:random:2 8:random:1 32:hazard:1 32:hazard:2 8:hazard:1
PORT_WR_SIZES   := $(sort $(foreach run,$(PORT_WR_RUNS),$(word 1,$(subst :, ,$(run)))))
port_wr_build    = $(if $(filter 32,$(1)),$(PORT_WR_BUILD),$(PORT_WR_BUILD)_slots$(1))

PORT_WR_RTL     := $(addprefix $(RTL_DIR)/,hic_prefix_or.v hic_prio_enc.v hic_rr_arb.v \
                   hic_ram_1r1w.v hic_fifo.v hic_port_dec.v hic_port_idq.v hic_port_cpl.v \
                   hic_port_rec.v hic_port_wr.v)
PORT_WR_SOURCES := $(PORT_DIR)/hic_port_wr_tb.sv
PORT_WR_DEPS    := $(PORT_WR_SOURCES) $(PORT_WR_RTL) $(RTL_DIR)/hic_defs.vh $(RTL_DIR)/macro.f \
                   $(PORT_CHECKERS) $(wildcard $(RTL_DIR)/macro/*.v)

PORT_WR_VFLAGS := $(subst hic_port_rd_tb,hic_port_wr_tb,$(PORT_VFLAGS))

define port_wr_build_rule
$(call port_wr_build,$(1))/Vhic_port_wr_tb: $(PORT_WR_DEPS)
	@mkdir -p $(call port_wr_build,$(1))
	$(PORT_VERILATOR) $(PORT_WR_VFLAGS) --Mdir $(call port_wr_build,$(1)) -o Vhic_port_wr_tb \
	  -GSLOTS=$(1) -f $(RTL_DIR)/macro.f $(PORT_WR_RTL) $(PORT_CHECKERS) $(PORT_WR_SOURCES)
endef
$(foreach size,$(PORT_WR_SIZES),$(eval $(call port_wr_build_rule,$(size))))

.PHONY: test-port-wr
test-port-wr:
	@mkdir -p $(PORT_WR_BUILD)/log
	@status=0; for size in $(PORT_WR_SIZES); do \
	  build=$(PORT_WR_BUILD)$$([ $$size = 32 ] || echo _slots$$size); \
	  if ! $(MAKE) --no-print-directory $$build/Vhic_port_wr_tb \
	      > $(PORT_WR_BUILD)/log/build_$$size.log 2>&1; then \
	    tail -n 20 $(PORT_WR_BUILD)/log/build_$$size.log; \
	    echo "FAIL port_wr build slots=$$size, see $(PORT_WR_BUILD)/log/build_$$size.log"; \
	    status=1; fi; \
	done; exit $$status
	@printf '%s\n' $(PORT_WR_RUNS) | xargs -P $(PORT_JOBS) -I{} sh -c \
	  'size=$${1%%:*}; rest=$${1#*:}; test=$${rest%%:*}; seed=$${rest##*:}; \
	   build=$(PORT_WR_BUILD)$$([ $$size = 32 ] || echo _slots$$size); \
	   timeout $(PORT_TIMEOUT) $$build/Vhic_port_wr_tb +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(PORT_RUN_FLAGS) \
	     > $(PORT_WR_BUILD)/log/$$test.slots$$size.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(PORT_WR_RUNS); do \
	  size=$${run%%:*}; rest=$${run#*:}; test=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(PORT_WR_BUILD)/log/$$test.slots$$size.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL port_wr $$test slots=$$size seed=$$seed $$(grep -c '%Error' $$log)" \
	      "assertion errors, first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || \
	      echo "FAIL port_wr $$test slots=$$size seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

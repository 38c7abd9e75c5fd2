# ============================================================================
# cmd.mk : command block and register block unit testbenches
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
CMD_DIR        := dv/cmd
CMD_BUILD      := $(BUILD_DIR)/cmd/unit
CMD_VERILATOR  ?= verilator
CMD_JOBS       ?= 2
CMD_BUILD_JOBS ?= 2
CMD_TIMEOUT    ?= 300

UNIT_TESTS     += test-cmd

# Every run is a bench, a variant, a test name and its fixed seed
CMD_RUNS := cmd:n:bad:1 cmd:n:init_flush:1 cmd:n:resize:1 cmd:n:resize:2 cmd:n:resize_fail:1 \
            cmd:n:ranges:1 cmd:n:reserve:1 cmd:n:compact:1 cmd:n:errors:1 cmd:n:quiesce:1 \
            cmd:n:requeue:1 cmd:n:requeue:2 cmd:n:fenced_error:1 cmd:n:settle:1 cmd:n:init_fence:1 \
            cmd:f:bad:1 cmd:f:resize:3 cmd:f:far:1 cmd:f:far:2 \
            cfg:n:reset_values:1 cfg:n:queues:1 cfg:n:irq:1 cfg:n:policy:1 cfg:n:status:1 \
            cfg:n:elog_stamp:1 cfg:f:queues:2 cfg:f:status:1

CMD_RTL      := $(addprefix $(RTL_DIR)/,hic_secded_dec.v hic_entry_dec.v hic_fifo.v \
                  hic_prefix_or.v hic_mig_cmd_walk.v hic_mig_cmd.v)
CMD_CHECKERS := dv/chk/hic_mig_cmd_chk.sv dv/chk/hic_fifo_chk.sv
CMD_SOURCES  := $(CMD_DIR)/hic_cmd_tb_top.sv
CMD_DEPS     := $(CMD_SOURCES) $(CMD_RTL) $(RTL_DIR)/hic_defs.vh $(CMD_CHECKERS)

CFG_RTL      := $(addprefix $(RTL_DIR)/,hic_fifo.v hic_prefix_or.v hic_rr_arb.v hic_cfg_pol.v \
                  hic_cfg.v)
CFG_CHECKERS := dv/chk/hic_cfg_chk.sv dv/chk/hic_cfg_pol_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
CFG_SOURCES  := $(CMD_DIR)/hic_cfg_tb_top.sv
CFG_DEPS     := $(CFG_SOURCES) $(CFG_RTL) $(RTL_DIR)/hic_defs.vh $(CFG_CHECKERS)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and longint on purpose
#   BLKANDNBLK, BLKSEQ       testbench models keep their state with blocking
#                            assignments in clocked blocks
CMD_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

CMD_VFLAGS := --binary --timing --assert -j $(CMD_BUILD_JOBS) --timescale 1ps/1ps \
              --x-assign unique --x-initial unique \
              +incdir+$(RTL_DIR) -I$(CMD_DIR) $(CMD_WAIVERS) -MAKEFLAGS OPT_FAST=$(UNIT_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=-O1

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
CMD_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# ----------------------------------------------------------------------------
# Build, one binary per bench and variant
# ----------------------------------------------------------------------------
CMD_BINARIES := $(foreach bench,cmd cfg,$(foreach variant,n f,$(CMD_BUILD)/$(bench)_$(variant)/Vtb))

$(CMD_BUILD)/cmd_%/Vtb: $(CMD_DEPS)
	@mkdir -p $(@D)
	$(CMD_VERILATOR) $(CMD_VFLAGS) --top-module hic_cmd_tb_top \
	  -GFAR_EN=$(if $(filter f,$*),1,0) --Mdir $(@D) -o Vtb \
	  $(CMD_RTL) $(CMD_CHECKERS) $(CMD_SOURCES)

$(CMD_BUILD)/cfg_%/Vtb: $(CFG_DEPS)
	@mkdir -p $(@D)
	$(CMD_VERILATOR) $(CMD_VFLAGS) --top-module hic_cfg_tb_top \
	  -GFAR_EN=$(if $(filter f,$*),1,0) --Mdir $(@D) -o Vtb \
	  $(CFG_RTL) $(CFG_CHECKERS) $(CFG_SOURCES)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-cmd
test-cmd:
	@mkdir -p $(CMD_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(CMD_BINARIES) > $(CMD_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(CMD_BUILD)/log/build.log; \
	  echo "FAIL cmd build, see $(CMD_BUILD)/log/build.log"; exit 1; fi
	@printf '%s\n' $(CMD_RUNS) | xargs -P $(CMD_JOBS) -I{} sh -c \
	  'bench=$${1%%:*}; rest=$${1#*:}; variant=$${rest%%:*}; rest=$${rest#*:}; \
	   test=$${rest%%:*}; seed=$${rest##*:}; \
	   timeout $(CMD_TIMEOUT) $(CMD_BUILD)/$${bench}_$$variant/Vtb +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(CMD_RUN_FLAGS) \
	     > $(CMD_BUILD)/log/$$bench.$$variant.$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(CMD_RUNS); do \
	  bench=$${run%%:*}; rest=$${run#*:}; variant=$${rest%%:*}; rest=$${rest#*:}; \
	  test=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(CMD_BUILD)/log/$$bench.$$variant.$$test.$$seed.log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL $${bench}_$$variant $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || echo "FAIL $${bench}_$$variant $$test seed=$$seed no result, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

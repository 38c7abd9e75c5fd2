# ============================================================================
# comp.mk : compressor unit testbench build, tests and corpus ratio
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
COMP_DIR        := dv/comp
COMP_BUILD      := $(BUILD_DIR)/comp
COMP_ONE_BUILD  := $(BUILD_DIR)/comp_one
COMP_VERILATOR  ?= verilator
COMP_JOBS       ?= 8
COMP_BUILD_JOBS ?= 0
COMP_TIMEOUT    ?= 300
COMP_CORPUS     ?= dv/tests/cases/corpus.list

# The corpus run is part of test-comp: a separate CI target would build the
# same binary in the same folder at the same time as test-comp.
UNIT_TESTS      += test-comp

# Every run is a test name and its fixed seed. The runs of COMP_ONE_RUNS use
# a build with one engine, where the restart of a full engine is checked and
# the rate is one engine's own.
COMP_RUNS := zero:1 literal_edges:1 match_edges:1 random:1 text:1 text:2 boundary:1 back_to_back:1 back_to_back:2 \
             cancel:1 cancel:2 backpressure:1 reset:1 reset:2 latency:1 rate:1
COMP_ONE_RUNS := rate:1 back_to_back:1 cancel:1 reset:1 wrap:1

COMP_COMMON   := hic_fifo hic_prefix_or hic_rr_arb hic_ram_1r1w
COMP_RTL      := $(addprefix $(RTL_DIR)/,$(addsuffix .v,$(COMP_COMMON))) \
                 $(wildcard $(RTL_DIR)/hic_comp*.v)
COMP_CHECKERS := dv/chk/hic_comp_chk.sv dv/chk/hic_comp_engine_chk.sv dv/chk/hic_fifo_chk.sv dv/chk/hic_rr_arb_chk.sv
COMP_SOURCES  := $(COMP_DIR)/hic_comp_tb_top.sv
# The reference model is required: without it the build, and so every test,
# fails.
COMP_C        := $(COMP_DIR)/hic_comp_tb.c $(COMP_DIR)/hic_comp_corpus.c dv/ref/hic_ref_lz4.c
COMP_OBJECTS  := $(addprefix $(COMP_BUILD)/c/,$(notdir $(COMP_C:.c=.o)))
COMP_DEPS     := $(COMP_SOURCES) $(COMP_RTL) $(COMP_OBJECTS) $(RTL_DIR)/hic_defs.vh \
                 dv/ref/hic_ref_lz4.h \
                 $(RTL_DIR)/macro.f $(COMP_CHECKERS) $(wildcard $(RTL_DIR)/macro/*.v)

# Warnings waived for the testbench build:
#   WIDTHTRUNC, WIDTHEXPAND  testbench arithmetic mixes int and longint on purpose
#   BLKANDNBLK, BLKSEQ       job tables shared with the test tasks are written
#                            with blocking assignments in the clocked monitor
COMP_WAIVERS := -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-BLKANDNBLK -Wno-BLKSEQ

# The fast path stays at -O1, where the other unit testbenches use -O0,
# because these runs took several times as long at -O0.
COMP_VFLAGS := --binary --timing --assert -j $(COMP_BUILD_JOBS) --timescale 1ps/1ps \
               --x-assign unique --x-initial unique \
               --top-module hic_comp_tb_top +incdir+$(RTL_DIR) -I$(COMP_DIR) \
               $(COMP_WAIVERS) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
COMP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000 +corpus=$(COMP_CORPUS)

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The one-engine build has a folder of its own beside the other. Verilator's
# makefile searches the parent folder (VPATH ..) for its targets, so inside
# build/comp it took that build's precompiled header as its own and failed.
# The C sources are compiled as C, apart from the Verilator build, which
# would compile them as C++ without C linkage
define comp_object
$(COMP_BUILD)/c/$(notdir $(1:.c=.o)): $(1)
	@mkdir -p $(COMP_BUILD)/c
	$(CC) -O2 -Wall -Idv/ref -c -o $$@ $$<
endef
$(foreach source,$(COMP_C),$(eval $(call comp_object,$(source))))

$(COMP_BUILD)/Vhic_comp_tb_top: $(COMP_DEPS)
	@mkdir -p $(COMP_BUILD)
	$(COMP_VERILATOR) $(COMP_VFLAGS) --Mdir $(COMP_BUILD) -o Vhic_comp_tb_top \
	  -f $(RTL_DIR)/macro.f $(COMP_RTL) $(COMP_CHECKERS) $(COMP_SOURCES) \
	  -LDFLAGS "$(abspath $(COMP_OBJECTS)) -llz4"

$(COMP_ONE_BUILD)/Vhic_comp_tb_top: $(COMP_DEPS)
	@mkdir -p $(COMP_ONE_BUILD)
	$(COMP_VERILATOR) $(COMP_VFLAGS) -GENGINES=1 --Mdir $(COMP_ONE_BUILD) -o Vhic_comp_tb_top \
	  -f $(RTL_DIR)/macro.f $(COMP_RTL) $(COMP_CHECKERS) $(COMP_SOURCES) \
	  -LDFLAGS "$(abspath $(COMP_OBJECTS)) -llz4"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# A run without a PASS line (build failure, crash, time-out) counts as FAIL,
# and so does a PASS line in a log that holds a failed assertion.
.PHONY: test-comp test-corpus comp-build comp-build-one

# Both builds link the model objects, which are made once before either.
comp-build: $(COMP_OBJECTS)
	@mkdir -p $(COMP_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(COMP_BUILD)/Vhic_comp_tb_top \
	    > $(COMP_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(COMP_BUILD)/log/build.log; \
	  echo "FAIL comp build, see $(COMP_BUILD)/log/build.log"; exit 1; fi

comp-build-one: $(COMP_OBJECTS)
	@mkdir -p $(COMP_ONE_BUILD)/log
	@if ! $(MAKE) --no-print-directory $(COMP_ONE_BUILD)/Vhic_comp_tb_top \
	    > $(COMP_ONE_BUILD)/log/build.log 2>&1; then \
	  tail -n 20 $(COMP_ONE_BUILD)/log/build.log; \
	  echo "FAIL comp build, see $(COMP_ONE_BUILD)/log/build.log"; exit 1; fi

# $(1) build directory, $(2) runs
define comp_runs
	@printf '%s\n' $(2) | xargs -P $(COMP_JOBS) -I{} sh -c \
	  'test=$${1%%:*}; seed=$${1##*:}; \
	   timeout $(COMP_TIMEOUT) $(1)/Vhic_comp_tb_top +test=$$test +seed=$$seed \
	     +verilator+seed+$$seed $(COMP_RUN_FLAGS) \
	     > $(1)/log/$$test.$$seed.log 2>&1; true' sh {}
	@status=0; \
	for run in $(2); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(1)/log/$$test.$$seed.log; \
	  grep -E '^MEASURE' $$log; \
	  if grep -q '%Error' $$log; then \
	    echo "FAIL comp $$test seed=$$seed $$(grep -c '%Error' $$log) assertion errors," \
	      "first: $$(grep -m1 '%Error' $$log | sed 's/.*Assertion failed in //')"; \
	    status=1; \
	  elif grep -q '^PASS' $$log; then \
	    grep -E '^PASS' $$log; \
	  else \
	    grep -E '^FAIL' $$log || { tail -n 5 $$log; \
	      echo "FAIL comp $$test seed=$$seed no result, see $$log"; }; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
endef

test-comp: comp-build comp-build-one
	$(call comp_runs,$(COMP_BUILD),$(COMP_RUNS) corpus:1)
	$(call comp_runs,$(COMP_ONE_BUILD),$(COMP_ONE_RUNS))

# The corpus is built from installed files at run time, so the run fails when
# a listed file is missing
test-corpus: comp-build
	$(call comp_runs,$(COMP_BUILD),corpus:1)

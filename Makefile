# ============================================================================
# Makefile : lint, elaboration, tests, mutants and synthesis
# ============================================================================

SHELL         := /bin/bash
.DEFAULT_GOAL := all

RTL_DIR       ?= rtl
BUILD_DIR     ?= build
VARIANTS      := n f
MACRO_LIST    := $(RTL_DIR)/macro.f
MACROS        := $(basename $(notdir $(wildcard $(RTL_DIR)/macro/*.v)))

export RTL_DIR BUILD_DIR

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------

# When ccache is installed, the C++ of every Verilator build goes through one
# cache in the build folder, keyed on the preprocessed source and the
# precompiled header. A run builds the Verilator runtime many times, and a
# mutant changes few of the files that Verilator writes for its testbench.
ifneq ($(shell command -v ccache),)
OBJCACHE          ?= ccache
CCACHE_DIR        ?= $(abspath $(BUILD_DIR))/ccache
CCACHE_BASEDIR    ?= $(CURDIR)
CCACHE_NOHASHDIR  ?= 1
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR CCACHE_SLOPPINESS
endif

.PHONY: all lint lint-waivers elab test test-unit test-top-n mutants synth

all: lint test elab

# ----------------------------------------------------------------------------
# Test fragments
# ----------------------------------------------------------------------------

# The top-level testbench is required. Every other folder of dv/ may hold one
# unit testbench fragment, which adds its target to UNIT_TESTS, and the
# protocol models serve only the model target.
TOP_MK        := dv/tb/top.mk
PROTOCOL_MK   := dv/protocol/protocol.mk
UNIT_MKS      := $(filter-out $(TOP_MK) $(PROTOCOL_MK),$(wildcard dv/*/*.mk))
UNIT_TESTS    :=

# Unit testbenches whose runs take seconds compile the fast path of their
# generated C++ at -O0, which halves the build. Every mutant rebuilds its
# testbench in full, because the design is flattened into one class and one
# changed RTL line changes every generated file, so the compiler cache has
# little to supply.
UNIT_OPT_FAST ?= -O0

-include $(TOP_MK)
-include $(UNIT_MKS)
-include $(PROTOCOL_MK)

ifeq ($(wildcard $(PROTOCOL_MK)),)
model:
	@echo "model: $(PROTOCOL_MK) is not present"; exit 1
endif

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

# LINT_PARAMS overrides top-level parameters, as ELAB_PARAMS below
LINT_PARAMS   ?=

lint: lint-waivers $(foreach v,$(VARIANTS),lint-verilator-$(v) lint-slang-$(v))

# Waivers live in dv/lint/ with their reasons, never in the RTL
lint-waivers:
	@if grep -rn -E 'verilator[[:space:]]+lint_off|slang[[:space:]]+(lint|diagnostic)' $(RTL_DIR); then \
	  echo "lint: waivers in the RTL above must move to dv/lint/ with a reason"; exit 1; fi

lint-verilator-%:
	@mkdir -p $(BUILD_DIR)/lint/$*
	@echo "lint hic_top_$*: verilator -Wall"
	verilator --lint-only -Wall --top-module hic_top_$* $(addprefix -G,$(LINT_PARAMS)) \
	  --Mdir $(BUILD_DIR)/lint/$* dv/lint/hic.vlt \
	  -f $(RTL_DIR)/hic_$*.f -f $(MACRO_LIST)

lint-slang-%:
	@echo "lint hic_top_$*: slang"
	slang --top hic_top_$* -f dv/lint/slang.f $(addprefix -G ,$(LINT_PARAMS)) \
	  -f $(RTL_DIR)/hic_$*.f -f $(MACRO_LIST)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

# ELAB_PARAMS overrides top-level parameters, for example
# ELAB_PARAMS="$(REDUCED_PARAMS)" for the reduced block below.
ELAB_PARAMS   ?=

elab: $(addprefix elab-,$(VARIANTS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$*
	@ELAB_TOP=hic_top_$* ELAB_LIST="$(RTL_DIR)/hic_$*.f $(MACRO_LIST)" \
	  ELAB_MACROS="$(MACROS)" ELAB_OUT=$(BUILD_DIR)/elab/$* ELAB_PARAMS="$(ELAB_PARAMS)" \
	  yosys -q -l $(BUILD_DIR)/elab/$*/yosys.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/$*/yosys.log; \
	       echo "elab hic_top_$*: FAILED"; exit 1; }

# ----------------------------------------------------------------------------
# Reduced block
# ----------------------------------------------------------------------------

# Sizes of the reduced block (Interface Specification, Section 2.6). Its
# testbench takes only the sizes whose units the testbench does not reach
# into, and runs REDUCED_TESTS on N.
REDUCED_PARAMS    := RD_SLOTS=16 WR_SLOTS=8 MC_SETS=32 MC_MSHRS=4 MC_WBUF=4 \
                     COMP_ENGINES=2 DECOMP_ENGINES=2 LOCK_ENTRIES=16 LOCK_RESERVE=4 \
                     COPY_TASKS=32 COPY_SLOTS=32 DJ_JOBS=2
REDUCED_TB_PARAMS := RD_SLOTS=16 WR_SLOTS=8 LOCK_ENTRIES=16 LOCK_RESERVE=4 COPY_TASKS=32 \
                     COPY_SLOTS=32 DJ_JOBS=2
REDUCED_TESTS     := smoke promote_read demote long_bursts

.PHONY: reduced reduced-test
reduced:
	$(MAKE) lint elab BUILD_DIR=$(BUILD_DIR)/reduced LINT_PARAMS="$(REDUCED_PARAMS)" \
	  ELAB_PARAMS="$(REDUCED_PARAMS)"

reduced-test:
	$(MAKE) $(addprefix test-top-n-,$(REDUCED_TESTS)) BUILD_DIR=$(BUILD_DIR)/reduced \
	  TB_PARAMS="$(REDUCED_TB_PARAMS)"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Every test prints lines starting with PASS or FAIL, then its unit, name and
# seed. A test with any FAIL line has failed. A test target that exits
# non-zero without a FAIL line counts as one failed test, and a run that
# reports no test at all fails. The unit and top-level targets run side by
# side, and their logs are printed whole when both have ended.
TEST_LOG      := $(BUILD_DIR)/test/test.log

# Each unit target also leaves its output in UNIT_LOG_DIR, where the mutant
# run takes its baseline from when no source has changed since.
UNIT_LOG_DIR  := $(BUILD_DIR)/test/unit

test-unit: $(addprefix unit-log-,$(UNIT_TESTS))
	@test -n "$(UNIT_TESTS)" || echo "test-unit: no unit testbench fragment in dv/"

unit-log-%:
	@mkdir -p $(UNIT_LOG_DIR)
	@$(MAKE) --no-print-directory $* > $(UNIT_LOG_DIR)/$*.log 2>&1; status=$$?; \
	cat $(UNIT_LOG_DIR)/$*.log; exit $$status

test:
	@mkdir -p $(BUILD_DIR)/test
	@: > $(TEST_LOG); targets=test-unit; \
	if grep -qsE '^test-top[[:space:]]*:' $(TOP_MK); then \
	  targets="$$targets test-top"; \
	else \
	  echo "FAIL test-top (no test-top target in $(TOP_MK))" | tee -a $(TEST_LOG); \
	fi; \
	for target in $$targets; do \
	  rm -f $(BUILD_DIR)/test/$$target.status; \
	  { $(MAKE) --no-print-directory $$target > $(BUILD_DIR)/test/$$target.log 2>&1; \
	    echo $$? > $(BUILD_DIR)/test/$$target.status; } & \
	done; \
	wait; \
	for target in $$targets; do \
	  cat $(BUILD_DIR)/test/$$target.log; \
	  status=$$(cat $(BUILD_DIR)/test/$$target.status 2>/dev/null || echo lost); \
	  grep -E '^(PASS|FAIL)\b' $(BUILD_DIR)/test/$$target.log >> $(TEST_LOG); \
	  if [ "$$status" != 0 ] && \
	     ! grep -qE '^FAIL\b' $(BUILD_DIR)/test/$$target.log; then \
	    echo "FAIL $$target (exit status $$status)" | tee -a $(TEST_LOG); \
	  fi; \
	done; \
	awk '{ test = $$2 " " $$3 " " $$4 } \
	  $$1 == "FAIL" { failed[test] = 1 } $$1 == "PASS" { passed[test] = 1 } \
	  END { for (test in passed) if (!(test in failed)) pass_count++; \
	        for (test in failed) fail_count++; \
	        printf "%d passed, %d failed\n", pass_count, fail_count; \
	        exit !(pass_count > 0 && fail_count == 0) }' $(TEST_LOG)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

# A mutant rebuilds the testbench of its test. The limit covers a top-level
# rebuild (up to 17 minutes beside the other mutants), which a row whose
# unit has no testbench of its own still needs.
MUTANT_JOBS    ?= $(shell nproc 2>/dev/null || echo 2)
MUTANT_TIMEOUT ?= 1800

# Variant N half of the top-level tests. The mutants run it to save one
# testbench build, because every unit they change is common to both variants.
test-top-n: $(addprefix test-top-n-,$(TOP_TESTS))
	@test -n "$(TOP_TESTS)" || { echo "FAIL test-top-n (no tests in $(TOP_MK))"; exit 1; }

# Testbenches already built in BUILD_DIR by the test target are reused for
# the unchanged RTL. MUTANT_IDS limits the run to some rows of the table.
MUTANT_REUSE   ?= $(BUILD_DIR)
MUTANT_IDS     ?=

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  MUTANT_REUSE=$(MUTANT_REUSE) MUTANT_IDS="$(MUTANT_IDS)" \
	  bash dv/mutants/run.sh dv/mutants/mutants.tsv $(BUILD_DIR)/mutants

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# make synth maps every unit of both variants at full size, links each
# variant and times it (Hualpen-IMC Timing, Section 1.2), SYN_JOBS units at a
# time. It fails when a linked variant has negative setup slack or no timing
# summary. Hold is timed by the layout, whose clock tree it depends on.
# make synth UNIT=<module> maps and times one module alone.
SYN_JOBS      ?= 3
SYN_SHARED    := hic_port hic_mcache hic_comp hic_decomp hic_arb

ifeq ($(origin UNIT),command line)
synth: synth-unit
else
synth:
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-top VARIANT=f
	$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-top VARIANT=n \
	  $(foreach unit,$(SYN_SHARED),TOP_NETLIST_$(unit)=$(BUILD_DIR)/synth/top_f/$(unit)/netlist.v)
	@status=0; \
	for variant in f n; do \
	  wns=$$(sed -n 's/^wns_ps *//p' $(BUILD_DIR)/synth/top_$$variant/summary.txt 2>/dev/null); \
	  if [ -z "$$wns" ]; then verdict=FAIL; wns="no summary"; \
	  elif awk "BEGIN { exit !($$wns < 0) }"; then verdict=FAIL; else verdict=pass; fi; \
	  echo "synth hic_top_$$variant: worst setup slack $$wns ps: $$verdict"; \
	  [ $$verdict = pass ] || status=1; \
	done; exit $$status
endif

UNIT          ?= hic_top_n
SYN_PARAMS    ?=
SYN_OUT       ?= $(BUILD_DIR)/synth/$(UNIT)
SYN_LIB_DIR   := $(BUILD_DIR)/synth/lib
SYN_LIST      := $(RTL_DIR)/$(if $(filter hic_top_n,$(UNIT)),hic_n.f,hic_f.f)
SYN_BLACKBOX  ?=
SYN_NETLISTS  ?= $(SYN_OUT)/netlist.v
ASAP7_LIB     := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner standard cells, as named by the platform configuration
SYN_CELL_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYN_LIBS      := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_CELL_LIBS)))
SYN_MACRO_LIBS := $(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,$(MACROS)))

$(SYN_LIB_DIR)/%.lib:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_LIB_DIR)
	if [ -f $(ASAP7_LIB)/$*.lib.gz ]; then \
	  zcat $(ASAP7_LIB)/$*.lib.gz > $@.tmp; else cp $(ASAP7_LIB)/$*.lib $@.tmp; fi
	mv $@.tmp $@

synth-unit: $(SYN_LIBS)
	@mkdir -p $(SYN_OUT)
	SYN_TOP=$(UNIT) SYN_LIST="$(SYN_LIST)" SYN_OUT=$(SYN_OUT) \
	  SYN_LIBS="$(SYN_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  SYN_MACROS="$(MACROS)" SYN_PARAMS="$(SYN_PARAMS)" \
	  SYN_BLACKBOX="$(SYN_BLACKBOX)" \
	  yosys -q -l $(SYN_OUT)/yosys.log -c syn/synth.tcl
	$(MAKE) --no-print-directory synth-sta UNIT=$(UNIT) SYN_OUT=$(SYN_OUT) \
	  SYN_NETLISTS="$(SYN_NETLISTS)"

synth-sta: $(SYN_LIBS)
	set -o pipefail; SYN_TOP=$(UNIT) SYN_OUT=$(SYN_OUT) SYN_LIBS="$(SYN_LIBS)" \
	  SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_NETLISTS="$(SYN_NETLISTS)" \
	  sta -no_splash -exit syn/sta.tcl | tee $(SYN_OUT)/sta.log

# ----------------------------------------------------------------------------
# Whole-variant timing
# ----------------------------------------------------------------------------

# A flat synthesis of a variant does not fit in memory, so every unit is
# synthesized alone with the parameters that hic_core gives it, the top
# level is synthesized with the units as blackboxes, and OpenSTA times the
# linked netlists. VARIANT is n unless given.
#
#   make synth-top VARIANT=f        maps what is out of date, then times
#   make sta-top VARIANT=f          times the netlists as they are
#
# TOP_NETLIST_<unit> names a unit netlist made elsewhere, and a unit listed in
# TOP_BLACKBOX is linked as a port-only model, which leaves every path through
# it untimed. A unit with neither a netlist nor a model fails the link.
TOP_UNITS     := hic_cfg hic_port hic_mcache hic_lock hic_mig hic_comp \
                 hic_decomp hic_alloc hic_heat hic_arb \
                 $(if $(filter f,$(VARIANT)),hic_far)
TOP_OUT       := $(BUILD_DIR)/synth/top_$(VARIANT)
TOP_NETLIST   := $(TOP_OUT)/hic_top_$(VARIANT)/netlist.v
TOP_BLACKBOX  ?=
TOP_TIMED     := $(filter-out $(TOP_BLACKBOX),$(TOP_UNITS))
SYN_SOURCES   := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_DIR)/hic_f.f) \
                 $(RTL_DIR)/hic_defs.vh

$(foreach unit,$(TOP_UNITS),$(eval TOP_NETLIST_$(unit) ?= $(TOP_OUT)/$(unit)/netlist.v))
TOP_NETLISTS  := $(foreach unit,$(TOP_TIMED),$(TOP_NETLIST_$(unit)))
TOP_STUBS     := $(foreach unit,$(TOP_BLACKBOX),$(TOP_OUT)/hic_top_$(VARIANT)/$(unit).stub.v)

# A unit netlist depends on its own files and the shared modules only.
SYN_GLUE      := $(addprefix $(RTL_DIR)/,hic_core.v hic_top_n.v hic_top_f.v hic_meta_mux.v \
                   hic_reset.v)
SYN_UNIT_SRCS := $(foreach unit,$(TOP_UNITS) hic_far,\
                   $(filter $(RTL_DIR)/$(unit).v $(RTL_DIR)/$(unit)_%.v,$(SYN_SOURCES)))
SYN_COMMON    := $(filter-out $(SYN_UNIT_SRCS) $(SYN_GLUE),$(SYN_SOURCES))

# Unit parameters set by hic_core that differ from the unit defaults
TOP_PARAMS_f_hic_cfg   := FAR_EN=1
TOP_PARAMS_f_hic_mig   := FAR_EN=1
TOP_PARAMS_f_hic_alloc := FAR_EN=1
TOP_PARAMS_f_hic_heat  := FAR_EN=1 HOLD_CYCLES=0
TOP_PARAMS_n_hic_lock  := FAR_EN=0
TOP_PARAMS_n_hic_heat  := HOLD_CYCLES=0

.PHONY: synth-unit synth-sta synth-top synth-units sta-top

synth-units: $(TOP_NETLISTS)

define top_unit_rule
$(TOP_OUT)/$(1)/netlist.v: $(filter $(RTL_DIR)/$(1).v $(RTL_DIR)/$(1)_%.v,$(SYN_SOURCES)) \
    $(SYN_COMMON) syn/synth.tcl | $(SYN_LIBS)
	$$(MAKE) --no-print-directory synth-unit UNIT=$(1) SYN_OUT=$(TOP_OUT)/$(1) \
	  SYN_PARAMS="$(TOP_PARAMS_$(VARIANT)_$(1))"
endef
$(foreach unit,$(TOP_UNITS),$(eval $(call top_unit_rule,$(unit))))

$(TOP_NETLIST): $(SYN_SOURCES) syn/synth.tcl | $(SYN_LIBS)
	@mkdir -p $(dir $@)
	SYN_TOP=hic_top_$(VARIANT) SYN_LIST="$(RTL_DIR)/hic_$(VARIANT).f" \
	  SYN_OUT=$(dir $@) SYN_LIBS="$(SYN_LIBS)" \
	  SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" SYN_MACROS="$(MACROS)" \
	  SYN_PARAMS="" SYN_BLACKBOX="$(TOP_UNITS)" \
	  yosys -q -l $(dir $@)yosys.log -c syn/synth.tcl

$(TOP_STUBS): $(TOP_NETLIST)

synth-top: $(TOP_NETLISTS) $(TOP_NETLIST)
	$(MAKE) --no-print-directory sta-top

sta-top: | $(SYN_LIBS)
	@for netlist in $(TOP_NETLIST) $(TOP_NETLISTS) $(TOP_STUBS); do \
	  test -f $$netlist || { echo "sta-top: $$netlist is missing"; exit 1; }; \
	done
	@echo "sta-top: port-only models: $(if $(TOP_BLACKBOX),$(TOP_BLACKBOX),none)"
	$(MAKE) --no-print-directory synth-sta UNIT=hic_top_$(VARIANT) SYN_OUT=$(TOP_OUT) \
	  SYN_NETLISTS="$(TOP_NETLIST) $(TOP_NETLISTS) $(TOP_STUBS)"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# make pnr lays out every unit of both variants alone in the OpenROAD flow
# for ASAP7, with syn/pnr_config.mk and syn/hic.sdc for all of them. Units
# with size parameters are laid out at the smallest sizes of the Interface
# Specification, Section 2.6 (2 read and 2 write slots, 2 cache sets, miss
# handlers and write-back entries, 2 engines, 4 lock entries with 2
# reserved, 8 copier tasks, 32 copier slots, 2 decompress-only jobs), with
# the unit parameters that hic_core derives from them, and the other units
# at full size. A layout passes when its sign-off check (syn/pnr_check.tcl)
# finds every net routed, no router DRC violation and no negative setup or
# hold slack at the WC and BC corners, and its routed netlist passes the
# gate-level checks. PNR_JOBS layouts run at once, each on PNR_CORES
# threads, largest first.
PNR_DIR       := $(BUILD_DIR)/pnr
PNR_JOBS      ?= 2
PNR_CORES     ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_LAYOUTS   := port mig_f mig_n lock_f lock_n mcache comp decomp alloc_f alloc_n arb far \
                 cfg_f cfg_n heat_f heat_n

# Unit and parameters of each layout, with CTX_W and TASK_W as hic_core
# derives them from LOCK_ENTRIES=4 and COPY_TASKS=8
PNR_UNIT_port    := hic_port
PNR_UNIT_mig_f   := hic_mig
PNR_UNIT_mig_n   := hic_mig
PNR_UNIT_lock_f  := hic_lock
PNR_UNIT_lock_n  := hic_lock
PNR_UNIT_mcache  := hic_mcache
PNR_UNIT_comp    := hic_comp
PNR_UNIT_decomp  := hic_decomp
PNR_UNIT_alloc_f := hic_alloc
PNR_UNIT_alloc_n := hic_alloc
PNR_UNIT_arb     := hic_arb
PNR_UNIT_far     := hic_far
PNR_UNIT_cfg_f   := hic_cfg
PNR_UNIT_cfg_n   := hic_cfg
PNR_UNIT_heat_f  := hic_heat
PNR_UNIT_heat_n  := hic_heat

PNR_MIG          := CONTEXTS=4 RESERVE=2 TASKS=8 SLOTS=32 DJ_JOBS=2 CTX_W=2 TASK_W=3
PNR_PARAMS_port    := RD_SLOTS=2 WR_SLOTS=2
PNR_PARAMS_mig_f   := FAR_EN=1 $(PNR_MIG)
PNR_PARAMS_mig_n   := FAR_EN=0 $(PNR_MIG)
PNR_PARAMS_lock_f  := FAR_EN=1 ENTRIES=4 CTX_W=2
PNR_PARAMS_lock_n  := FAR_EN=0 ENTRIES=4 CTX_W=2
PNR_PARAMS_mcache  := SETS=2 MSHRS=2 WBUF=2 CTX_W=2
PNR_PARAMS_comp    := ENGINES=2 CTX_W=2
PNR_PARAMS_decomp  := ENGINES=2 JOB_W=3
PNR_PARAMS_alloc_f := FAR_EN=1
PNR_PARAMS_alloc_n := FAR_EN=0
PNR_PARAMS_cfg_f   := FAR_EN=1
PNR_PARAMS_heat_f  := FAR_EN=1 HOLD_CYCLES=0
PNR_PARAMS_heat_n  := HOLD_CYCLES=0

PNR_FLOW       = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(CURDIR)/syn/pnr_config.mk WORK_HOME=$(abspath $(PNR_DIR)) \
                 PNR_LAYOUT=$(1) PNR_UNIT=$(PNR_UNIT_$(1)) PNR_PARAMS="$(PNR_PARAMS_$(1))" \
                 NUM_CORES=$(PNR_CORES)
PNR_CHECK_FILE = $(PNR_DIR)/reports/asap7/hic/$(1)/hic_check.txt

.PHONY: pnr $(addprefix pnr-,$(PNR_LAYOUTS))

# Every layout runs to its end before the summary, so one failure does not
# hide another. A layout passes only when its flow, its sign-off check and
# both gate-level checks of its routed netlist (dv/gls/gls.mk) pass.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_LAYOUTS))
	@status=0; \
	for layout in $(PNR_LAYOUTS); do \
	  result=$$(cat $(PNR_DIR)/$$layout.result 2>/dev/null); \
	  echo "pnr $$layout: $${result:-FAIL}"; \
	  [ "$$result" = pass ] || status=1; \
	done; exit $$status

define pnr_rule
pnr-$(1):
	@mkdir -p $(PNR_DIR)
	@rm -f $(call PNR_CHECK_FILE,$(1)) $(PNR_DIR)/$(1).result
	@echo "pnr $(1): $(PNR_UNIT_$(1)) $(PNR_PARAMS_$(1)), log in $(PNR_DIR)/$(1).log"
	@$(call PNR_FLOW,$(1)) finish > $(PNR_DIR)/$(1).log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/$(1).log; echo "pnr $(1): the flow stopped"; exit 1; }
	@$(call PNR_FLOW,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=hic_check \
	  > $(PNR_DIR)/$(1).check.log 2>&1; \
	  cat $(call PNR_CHECK_FILE,$(1)) 2>/dev/null || \
	  { tail -n 20 $(PNR_DIR)/$(1).check.log; echo "pnr $(1): no check result"; exit 1; }; \
	  grep -q '^result *pass' $(call PNR_CHECK_FILE,$(1))
	@$(MAKE) --no-print-directory gls-reset-$(1)
	@$(MAKE) --no-print-directory gls-top-$(1)
	@echo pass > $(PNR_DIR)/$(1).result
endef
$(foreach layout,$(PNR_LAYOUTS),$(eval $(call pnr_rule,$(layout))))

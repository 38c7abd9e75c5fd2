# ============================================================================
# gls.mk : gate-level checks of the unit netlists
# ============================================================================

# These targets serve make pnr and add nothing to UNIT_TESTS, so make test
# never runs them.
#
#   make gls-reset-<layout>    X-start reset check of one netlist in Icarus
#   make gls-reset             the same for every layout
#   make gls-top-<layout>      top-level smoke test with one netlist in Verilator
#   make gls-top               the same for every layout in GLS_TOP_LAYOUTS
#
# A layout's netlist is GLS_NETLIST_<layout> when given, or else the routed
# netlist of the layout flow.

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
GLS_DIR        := dv/gls
GLS_BUILD      := $(BUILD_DIR)/gls
GLS_RESULTS    ?= $(BUILD_DIR)/pnr/results/asap7/hic
GLS_IVERILOG   ?= iverilog
GLS_VVP        ?= vvp
GLS_TIMEOUT    ?= 600
GLS_CELL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS       = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(wildcard $(GLS_CELL_DIR)/empty.v)

GLS_LAYOUTS    ?= heat_f heat_n cfg_f cfg_n far arb alloc_f alloc_n port mcache lock_f lock_n \
                  mig_f mig_n comp decomp

GLS_TOP_LAYOUTS ?= $(GLS_LAYOUTS)

# Each layout runs one test that drives its unit, smoke where the unit
# carries every test's traffic or, as for the decompressor and the migration
# engine, where smoke's read of a compressed page reaches it.
# GLS_TOP_TEST_<layout> picks another.
GLS_TOP_TEST_heat_f  ?= heat_promote
GLS_TOP_TEST_heat_n  ?= heat_promote
GLS_TOP_TEST_cfg_f   ?= apb_regs
GLS_TOP_TEST_cfg_n   ?= apb_regs
GLS_TOP_TEST_far     ?= far_access
GLS_TOP_TEST_arb     ?= smoke
GLS_TOP_TEST_alloc_f ?= demote
GLS_TOP_TEST_alloc_n ?= demote
GLS_TOP_TEST_comp    ?= demote
GLS_TOP_TEST_decomp  ?= smoke
GLS_TOP_TEST_mig_f   ?= smoke
GLS_TOP_TEST_mig_n   ?= smoke
gls_top_test = $(or $(GLS_TOP_TEST_$(1)),smoke)

# A netlist of over 100,000 cells runs about 70 cycles a second in Verilator,
# so the wall-clock limit of a run is raised.
GLS_RUN_TIMEOUT ?= 3600

# A unit laid out at reduced size runs in a top level of the same sizes
# (Interface Specification, Section 2.6). The lock entries set the context
# width of the cache, lock, migration and compressor units, and the copier
# tasks set the job width of the decompressor.
GLS_SMALL_LOCK         := LOCK_ENTRIES=4 LOCK_RESERVE=2
GLS_SMALL_COPY         := COPY_TASKS=8 COPY_SLOTS=32 DJ_JOBS=2
GLS_TB_PARAMS_port     ?= RD_SLOTS=2 WR_SLOTS=2
GLS_TB_PARAMS_mcache   ?= MC_SETS=2 MC_MSHRS=2 MC_WBUF=2 $(GLS_SMALL_LOCK)
GLS_TB_PARAMS_lock_f   ?= $(GLS_SMALL_LOCK)
GLS_TB_PARAMS_lock_n   ?= $(GLS_SMALL_LOCK)
GLS_TB_PARAMS_mig_f    ?= $(GLS_SMALL_LOCK) $(GLS_SMALL_COPY)
GLS_TB_PARAMS_mig_n    ?= $(GLS_SMALL_LOCK) $(GLS_SMALL_COPY)
GLS_TB_PARAMS_comp     ?= COMP_ENGINES=2 $(GLS_SMALL_LOCK)
GLS_TB_PARAMS_decomp   ?= DECOMP_ENGINES=2 $(GLS_SMALL_COPY)

# A layout is its unit name less hic_, with _f or _n for the variant it
# belongs to. hic_far exists in F only, and hic_arb is the same in both.
gls_unit    = hic_$(patsubst %_f,%,$(patsubst %_n,%,$(1)))
gls_variant = $(if $(filter %_f far,$(1)),f,n)
gls_define  = HIC_GLS_$(shell echo $(patsubst %_f,%,$(patsubst %_n,%,$(1))) | tr a-z A-Z)
gls_netlist = $(or $(GLS_NETLIST_$(1)),$(GLS_RESULTS)/$(1)/6_final.v)

.PHONY: gls-reset gls-top

# ----------------------------------------------------------------------------
# X-start reset check
# ----------------------------------------------------------------------------
# Icarus starts every flop, cell state and RAM word at X. The run fails on a
# missing netlist or cell model, a compile error, a control output that is
# X or Z after reset, or a log without a PASS line.
gls-reset-%:
	@mkdir -p $(GLS_BUILD)/$*
	@netlist=$(call gls_netlist,$*); unit=$(call gls_unit,$*); out=$(GLS_BUILD)/$*; \
	if [ ! -f "$$netlist" ]; then \
	  echo "FAIL gls_reset $* no netlist $$netlist"; exit 1; fi; \
	if [ -z "$(strip $(GLS_CELLS))" ]; then \
	  echo "FAIL gls_reset $* no cell models in $(GLS_CELL_DIR)"; exit 1; fi; \
	if ! awk -v unit=$$unit -f $(GLS_DIR)/hic_gls_ports.awk $$netlist \
	    > $$out/hic_gls_harness.vh 2> $$out/harness.log; then \
	  cat $$out/harness.log; echo "FAIL gls_reset $* no harness for $$unit"; exit 1; fi; \
	if ! $(GLS_IVERILOG) -g2005 -o $$out/reset.vvp -I$$out \
	    -Phic_gls_reset_tb.LAYOUT=\"$*\" -s hic_gls_reset_tb \
	    $(GLS_DIR)/hic_gls_reset_tb.v $$netlist $(GLS_CELLS) $(wildcard $(RTL_DIR)/macro/*.v) \
	    > $$out/compile.log 2>&1; then \
	  grep -v "sorry: ifnone" $$out/compile.log | head -n 20; \
	  echo "FAIL gls_reset $* compile error, see $$out/compile.log"; exit 1; fi; \
	timeout $(GLS_TIMEOUT) $(GLS_VVP) -n $$out/reset.vvp > $$out/reset.log 2>&1; \
	grep -E "^(PASS|FAIL|UNKNOWN|INFO) " $$out/reset.log | head -n 40; \
	if grep -qE "^FAIL " $$out/reset.log; then exit 1; fi; \
	if ! grep -qE "^PASS " $$out/reset.log; then \
	  echo "FAIL gls_reset $* no result, see $$out/reset.log"; exit 1; fi

gls-reset:
	@mkdir -p $(GLS_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix gls-reset-,$(GLS_LAYOUTS)) \
	  > $(GLS_BUILD)/reset_summary.txt 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL) " $(GLS_BUILD)/reset_summary.txt; \
	echo "gls-reset: $$(grep -c '^PASS ' $(GLS_BUILD)/reset_summary.txt) passed," \
	  "$$(grep -c '^FAIL ' $(GLS_BUILD)/reset_summary.txt) failed"; \
	exit $$status

# ----------------------------------------------------------------------------
# Top-level test with one unit netlist
# ----------------------------------------------------------------------------
# The testbench of dv/tb is built with the netlist in place of the unit's own
# RTL file, in the variant of the layout. HIC_GLS_<UNIT> leaves out the
# unit's bound checker and every hierarchical reference into it, so the test
# sees the unit at its ports only. The checkers of the other units stay on.
#
# Warnings waived for the gate-level build, on top of those of the top level:
#   SPECIFYIGN               the cell models' specify blocks hold zero delays
#   PINNOTFOUND              hic_core sets the unit's parameters, which the
#                            netlist holds as built
#   UNOPTFLAT                a netlist bus can carry bits of both ends of a
#                            path through the unit, which Verilator takes for
#                            a loop; make elab rules out real loops in the RTL
GLS_VFLAGS := --timescale-override 1ps/1ps -Wno-SPECIFYIGN -Wno-PINNOTFOUND -Wno-UNOPTFLAT

gls-top-%:
	@mkdir -p $(GLS_BUILD)
	@netlist=$(call gls_netlist,$*); \
	if [ ! -f "$$netlist" ]; then \
	  echo "FAIL gls_top $* no netlist $$netlist"; exit 1; fi; \
	if [ -z "$(filter $*,$(GLS_LAYOUTS))" ]; then \
	  echo "FAIL gls_top $* is not in GLS_LAYOUTS"; exit 1; fi; \
	if [ -z "$(strip $(GLS_CELLS))" ]; then \
	  echo "FAIL gls_top $* no cell models in $(GLS_CELL_DIR)"; exit 1; fi
	@if ! $(MAKE) --no-print-directory GLS_LAYOUT=$* TB_PARAMS="$(GLS_TB_PARAMS_$*)" \
	    $(TB_BUILD)/tb_gls_$*/Vhic_tb_top > $(GLS_BUILD)/top_$*_build.log 2>&1; then \
	  grep -E "^%Error|error:" $(GLS_BUILD)/top_$*_build.log | head -n 20; \
	  echo "FAIL gls_top $* build, see $(GLS_BUILD)/top_$*_build.log"; exit 1; fi
	@$(MAKE) --no-print-directory gls-top-run-$*
	@echo "PASS gls_top $* $(call gls_top_test,$*) seed=$(TB_SEED) $(call gls_unit,$*) netlist in" \
	  "hic_top_$(call gls_variant,$*)$(if $(GLS_TB_PARAMS_$*), $(GLS_TB_PARAMS_$*))"

gls-top:
	@mkdir -p $(GLS_BUILD)
	@$(MAKE) --no-print-directory -k $(addprefix gls-top-,$(GLS_TOP_LAYOUTS)) \
	  > $(GLS_BUILD)/top_summary.txt 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL) " $(GLS_BUILD)/top_summary.txt; \
	echo "gls-top: $$(grep -c '^PASS gls_top' $(GLS_BUILD)/top_summary.txt) passed," \
	  "$$(grep -c '^FAIL ' $(GLS_BUILD)/top_summary.txt) failed"; \
	exit $$status

# One run of the test, with the checks of the top-level runs
# tb_run reads TB_RUN_TIMEOUT when the rule is made, so it is set around it.
GLS_TOP_TIMEOUT := $(TB_RUN_TIMEOUT)
TB_RUN_TIMEOUT  := $(GLS_RUN_TIMEOUT)
$(foreach l,$(GLS_LAYOUTS),$(eval .PHONY: gls-top-run-$(l)))
$(foreach l,$(GLS_LAYOUTS),$(eval gls-top-run-$(l): ; $(call tb_run,gls_$(l),$(call gls_top_test,$(l)),$(TB_RUN_FLAGS))))
TB_RUN_TIMEOUT  := $(GLS_TOP_TIMEOUT)

ifneq ($(GLS_LAYOUT),)
GLS_TB      := $(TB_BUILD)/tb_gls_$(GLS_LAYOUT)
GLS_UNIT    := $(call gls_unit,$(GLS_LAYOUT))
GLS_VARIANT := $(call gls_variant,$(GLS_LAYOUT))
GLS_NETLIST := $(call gls_netlist,$(GLS_LAYOUT))

$(GLS_TB)/Vhic_tb_top: $(TB_DEPS) $(GLS_TB)/hic_ref.o $(GLS_NETLIST)
	@mkdir -p $(GLS_TB)
	grep -vx '$(RTL_DIR)/$(GLS_UNIT).v' $(RTL_DIR)/hic_$(GLS_VARIANT).f > $(GLS_TB)/rtl.f
	@test $$(( $$(wc -l < $(RTL_DIR)/hic_$(GLS_VARIANT).f) - $$(wc -l < $(GLS_TB)/rtl.f) )) -eq 1 || \
	  { echo "FAIL gls_top $(GLS_LAYOUT): $(GLS_UNIT) is not in hic_$(GLS_VARIANT).f"; exit 1; }
	@rm -f $@
	$(TB_VERILATOR) $(TB_VFLAGS) $(GLS_VFLAGS) --Mdir $(GLS_TB) -o Vhic_tb_top \
	  $(if $(filter f,$(GLS_VARIANT)),+define+HIC_VARIANT_F) +define+$(call gls_define,$(GLS_LAYOUT)) \
	  -f $(GLS_TB)/rtl.f -f $(RTL_DIR)/macro.f $(wildcard dv/chk/*.sv) $(TB_SOURCES) \
	  $(GLS_NETLIST) $(GLS_CELLS) -LDFLAGS "$(call tb_link,gls_$(GLS_LAYOUT))"
endif

# ============================================================================
# top.mk : top-level testbench build and test targets
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
TB_DIR        := dv/tb
TB_REF_DIR    := dv/ref
TB_SEED       ?= 1
TB_BUILD      ?= $(BUILD_DIR)
TB_CORES      := $(shell nproc 2>/dev/null || echo 2)
TB_JOBS       ?= $(TB_CORES)
TB_BUILD_JOBS ?= $(shell echo $$((($(TB_CORES) + 1) / 2)))
TB_VERILATOR  ?= verilator
TB_CC         ?= cc
TB_VLT_ROOT   := $(shell $(TB_VERILATOR) --getenv VERILATOR_ROOT)

TOP_TESTS := smoke bursts random hazard id_order outstanding page_states unsupported \
             disabled first_cycle reset_mid set_conflict ecc_single ecc_double dram_err \
             meta_fill_err meta_wb_err pinned mshr starvation latency throughput \
             apb_regs port_constants cross_4k w_early apb_strobes init_flush commands \
             pinned_command promote_read promote_write demote_3584 demote_3585 irq \
             far_access reset_mid_drain lock_write_behind_commit lock_heat_behind_commit \
             lock_fill_match lock_fill_waiter_evicted lock_read_before_free \
             lock_promote_partial_write heat_promote heat_decay heat_demote \
             demote write_mid_compress lock_meta_wb_reuse lock_write_behind_demote \
             lock_write_before_demote far_err_drain irq_full_log far_drain alloc_timeout \
             meta_evict_mig policy_tick lock_burst_comp_promote range_disable shrink_mid_alloc \
             reset_mid_mig lock_write_before_copy meta_evict_mid_mig policy resize_fail \
             lock_drain_demote_far lock_write_before_lock promote_err \
             lock_promote_err_after_write lock_promote_err_no_write lock_fenced_promote_late \
             mc_sram_single mc_sram_double_clean mc_sram_double_dirty mc_sram_double_mig \
             mc_sram_double_flush far_write_starve lock_drain_error_page \
             lock_fenced_promote_write lock_commit_pinned_release mc_sram_double_walk \
             lock_write_offered_demote heat_far_promote heat_far_promote_drain \
             lock_heat_far_drain compact lock_shrink_decomp_read lock_resize_error_page \
             lock_grow_redirected lock_grow_early_promote mig_share_starve \
             resize_grow resize_shrink reconfig_bound_disable lock_commit_pinned_release_pinned \
             lock_pinned_redirect_write reconfig_bound_resize lock_recopy_bound cmd_under_traffic \
             random_mig random_reset_mig reconfig_bound_drain reconfig_bound far_drain_read_job \
             dj_read_burst mig_bg_decomp_starve walker_hold_wait far_drain_frame_reserve \
             random_mig_sched answered_both_ports long_bursts reset_one_cycle \
             demote_during_walk walker_hold_place walker_hold_wait_far promote_load_grace \
             dj_read_order reset_release frame_shortage read_behind_held_write \
             held_line_writes

# Tests that do not pass yet (test-top-pending). They stay out of CI and are
# listed in the README's known issues.
TOP_TESTS_PENDING :=

# Tests in TOP_TESTS whose variant F run does not pass yet. Their N run stays
# in CI and their F run moves to test-top-pending.
TOP_TESTS_PENDING_F :=

TB_SOURCES := $(TB_DIR)/hic_tb_pkg.sv \
              $(TB_DIR)/hic_tb_host.sv \
              $(TB_DIR)/hic_tb_dram.sv \
              $(TB_DIR)/hic_tb_far.sv \
              $(TB_DIR)/hic_tb_apb.sv \
              $(TB_DIR)/hic_tb_wait.sv \
              $(TB_DIR)/hic_tb_top.sv

TB_DEPS := $(TB_SOURCES) $(TB_DIR)/hic_tb_env.svh $(TB_DIR)/hic_tb_tiers.svh \
           $(TB_DIR)/hic_tb_sram.svh $(TB_DIR)/hic_tb_pinned.svh $(TB_DIR)/hic_tb_cmd_traffic.svh \
           $(TB_DIR)/hic_tb_walker_hold.svh \
           $(TB_DIR)/hic_tb_grace.svh \
           $(TB_DIR)/hic_tb_dj_order.svh \
           $(TB_DIR)/hic_tb_frames.svh \
           $(TB_DIR)/hic_tb_reset_release.svh \
           $(TB_DIR)/hic_tb_held_write.svh \
           $(TB_DIR)/hic_tb_held_line.svh \
           $(TB_REF_DIR)/hic_ref.c \
           $(TB_REF_DIR)/hic_ref.h $(wildcard rtl/*.v rtl/*.vh rtl/macro/*.v dv/chk/*.sv)

# Warnings waived for the testbench build:
#   -Wno-lint                lint of the RTL is judged by the lint target with
#                            its own waivers, so this build does not repeat it
#   BLKANDNBLK               testbench state shared with the test tasks is
#                            written with blocking assignments
#   BLKSEQ                   the same, inside clocked testbench blocks
TB_WAIVERS := -Wno-lint -Wno-BLKANDNBLK -Wno-BLKSEQ

# Added Verilator options, for example --prof-cfuncs for a profiling build
TB_VFLAGS_EXTRA ?=

# Top-level sizes of the design under test, for example LOCK_ENTRIES=16
TB_PARAMS ?=

# The generated fast-path code stays at -O1 and the slow path at the
# compiler default (-O0). At -O2 the fast path of tb_n took 2.5 times the
# compile time and ran range_disable no faster, and Verilator's -O3 writes
# the same C++ as its default.
TB_VFLAGS := --binary --timing --assert -j $(TB_BUILD_JOBS) --timescale 1ps/1ps \
             --x-assign unique --x-initial unique \
             --top-module hic_tb_top -Irtl -I$(TB_DIR) +define+HIC_SIM_HOOKS \
             $(TB_WAIVERS) -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
             $(addprefix -G,$(TB_PARAMS)) $(TB_VFLAGS_EXTRA)

# A failing assertion stops the run unless the error limit is raised. It is
# raised so that the run ends with its own result, and any %Error in the log
# still fails the test.
tb_seed_flags = +verilator+rand+reset+2 +verilator+seed+$(1) +seed=$(1) \
                +verilator+error+limit+1000
# Added plusargs of a run, for example +dram_latency=90
TB_PLUSARGS ?=
TB_RUN_FLAGS = $(call tb_seed_flags,$(TB_SEED)) $(TB_PLUSARGS)

# Wall-clock limit of one run in seconds. Runs outside CI, such as the long
# form of random_mig_sched, may raise it.
TB_RUN_TIMEOUT ?= 600

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The model goes after the Verilated archive, which is named once more behind
# it so that the DPI exports the model calls are pulled in, then liblz4.
tb_link = $(abspath $(TB_BUILD)/tb_$(1)/hic_ref.o) Vhic_tb_top__ALL.a -llz4

$(TB_BUILD)/tb_%/hic_ref.o: $(TB_REF_DIR)/hic_ref.c $(TB_REF_DIR)/hic_ref.h \
                            $(TB_REF_DIR)/hic_ref_lz4.c $(TB_REF_DIR)/hic_ref_lz4.h
	@mkdir -p $(@D)
	$(TB_CC) -std=c99 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(TB_VLT_ROOT)/include/vltstd \
	  -c $< -o $@

$(TB_BUILD)/tb_n/Vhic_tb_top: $(TB_DEPS) $(TB_BUILD)/tb_n/hic_ref.o
	@test -f rtl/hic_n.f && test -f rtl/macro.f || \
	  { echo "FAIL build tb_n: rtl/hic_n.f or rtl/macro.f missing"; exit 1; }
	@rm -f $@
	$(TB_VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/tb_n -o Vhic_tb_top \
	  -f rtl/hic_n.f -f rtl/macro.f $(wildcard dv/chk/*.sv) \
	  $(TB_SOURCES) -LDFLAGS "$(call tb_link,n)"

$(TB_BUILD)/tb_f/Vhic_tb_top: $(TB_DEPS) $(TB_BUILD)/tb_f/hic_ref.o
	@test -f rtl/hic_f.f && test -f rtl/macro.f || \
	  { echo "FAIL build tb_f: rtl/hic_f.f or rtl/macro.f missing"; exit 1; }
	@rm -f $@
	$(TB_VERILATOR) $(TB_VFLAGS) --Mdir $(TB_BUILD)/tb_f -o Vhic_tb_top +define+HIC_VARIANT_F \
	  -f rtl/hic_f.f -f rtl/macro.f $(wildcard dv/chk/*.sv) \
	  $(TB_SOURCES) -LDFLAGS "$(call tb_link,f)"

.PHONY: tb-build
tb-build: $(TB_BUILD)/tb_n/Vhic_tb_top $(TB_BUILD)/tb_f/Vhic_tb_top

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Each run prints one result line. A run without a PASS line (crash,
# time-out, missing binary) fails, and so does a PASS in a log that holds a
# failed assertion. The fourth argument, a seed, names the log and replaces
# TB_SEED.
define tb_run
	@mkdir -p $(TB_BUILD)/tb_$(1)/log
	@log=$(TB_BUILD)/tb_$(1)/log/$(2)$(if $(4),_seed$(4)).log; \
	timeout $(TB_RUN_TIMEOUT) $(TB_BUILD)/tb_$(1)/Vhic_tb_top +test=$(2) $(3) > $$$$log 2>&1; \
	grep -E "^MEASURE" $$$$log | sed "s/^/MEASURE hic_top_$(1) $(2) /;s/MEASURE \(.*\) MEASURE/MEASURE \1/"; \
	result=$$$$(grep -m1 -E "^(PASS|FAIL) " $$$$log); \
	asserts=$$$$(grep -c "%Error" $$$$log); \
	first=$$$$(grep -m1 "%Error" $$$$log | sed "s/.*Assertion failed in //;s/: .*//"); \
	if [ -z "$$$$result" ]; then \
	  echo "FAIL hic_top_$(1) $(2) seed=$(or $(4),$(TB_SEED)) no result, see $$$$log"; exit 1; \
	elif [ "$$$$asserts" -gt 0 ]; then \
	  echo "FAIL hic_top_$(1) $(2) seed=$(or $(4),$(TB_SEED)) $$$$(echo $$$$result | cut -d' ' -f5-)" \
	    "assertions=$$$$asserts first=$$$$first"; exit 1; \
	else \
	  echo "$$$$result"; echo "$$$$result" | grep -q "^PASS"; \
	fi
endef

$(foreach t,$(TOP_TESTS),$(eval .PHONY: test-top-n-$(t) test-top-f-$(t)))
$(foreach t,$(TOP_TESTS),$(eval test-top-n-$(t): $(TB_BUILD)/tb_n/Vhic_tb_top ; $(call tb_run,n,$(t),$(TB_RUN_FLAGS))))
$(foreach t,$(TOP_TESTS),$(eval test-top-f-$(t): $(TB_BUILD)/tb_f/Vhic_tb_top ; $(call tb_run,f,$(t),$(TB_RUN_FLAGS))))

$(foreach t,$(TOP_TESTS_PENDING),$(eval .PHONY: test-pending-n-$(t) test-pending-f-$(t)))
$(foreach t,$(TOP_TESTS_PENDING),$(eval test-pending-n-$(t): $(TB_BUILD)/tb_n/Vhic_tb_top ; $(call tb_run,n,$(t),$(TB_RUN_FLAGS))))
$(foreach t,$(TOP_TESTS_PENDING),$(eval test-pending-f-$(t): $(TB_BUILD)/tb_f/Vhic_tb_top ; $(call tb_run,f,$(t),$(TB_RUN_FLAGS))))

# ----------------------------------------------------------------------------
# Seeded runs
# ----------------------------------------------------------------------------
# Random tests run on more fixed seeds than TB_SEED, one target per test and
# seed (test-top-n-random-seed2). A run that fails is listed as test:seed in
# TOP_SEED_RUNS_PENDING until it passes on both variants.
TOP_SEED_RUNS         := random:2 random:3 random_mig:2 random_mig:3 random_reset_mig:2 \
                         random_reset_mig:3 dj_read_order:2 promote_load_grace:13 \
                         promote_load_grace:19 reset_release:2 reset_release:3
TOP_SEED_RUNS_PENDING :=

seed_test = $(word 1,$(subst :, ,$(1)))
seed_value = $(word 2,$(subst :, ,$(1)))
seed_target = $(call seed_test,$(1))-seed$(call seed_value,$(1))

define seed_rules
.PHONY: $(2)-n-$(call seed_target,$(1)) $(2)-f-$(call seed_target,$(1))
$(2)-n-$(call seed_target,$(1)): $(TB_BUILD)/tb_n/Vhic_tb_top
	$(call tb_run,n,$(call seed_test,$(1)),$(call tb_seed_flags,$(call seed_value,$(1))),$(call seed_value,$(1)))
$(2)-f-$(call seed_target,$(1)): $(TB_BUILD)/tb_f/Vhic_tb_top
	$(call tb_run,f,$(call seed_test,$(1)),$(call tb_seed_flags,$(call seed_value,$(1))),$(call seed_value,$(1)))
endef
$(foreach r,$(TOP_SEED_RUNS),$(eval $(call seed_rules,$(r),test-top)))
$(foreach r,$(TOP_SEED_RUNS_PENDING),$(eval $(call seed_rules,$(r),test-pending)))

# Any top-level test over a list of seeds, outside CI:
#   make test-seeds TEST=random_mig VARIANT=n SEEDS="1 2 3 4 5"
TEST    ?= random
VARIANT ?= n
SEEDS   ?= 1 2 3

.PHONY: test-seeds
test-seeds: $(TB_BUILD)/tb_$(VARIANT)/Vhic_tb_top
	@status=0; \
	for seed in $(SEEDS); do \
	  $(MAKE) --no-print-directory TB_SEED=$$seed tb-seed-run || status=1; \
	done; \
	exit $$status

.PHONY: tb-seed-run
$(eval tb-seed-run: ; $(call tb_run,$(VARIANT),$(TEST),$(TB_RUN_FLAGS),$(TB_SEED)))

# Tests of over 30,000 cycles on seed 1, longest first, each followed by its
# runs on other seeds. They start first, so that the parallel runs end close
# together. A test that joins TOP_TESTS with as many cycles belongs here too.
TOP_TESTS_LONG := random_mig_sched random_reset_mig random_mig reconfig_bound cmd_under_traffic \
             frame_shortage \
             mig_bg_decomp_starve \
             reconfig_bound_drain resize_grow resize_shrink reconfig_bound_resize \
             reconfig_bound_disable mig_share_starve dj_read_burst dj_read_order \
             lock_commit_pinned_release_pinned lock_pinned_redirect_write compact \
             lock_grow_early_promote lock_shrink_decomp_read lock_fenced_promote_write demote \
             lock_meta_wb_reuse policy resize_fail init_flush heat_promote heat_demote \
             heat_decay promote_read demote_3584 \
             demote_3585 lock_read_before_free hazard promote_write far_access \
             lock_heat_behind_commit reset_mid_drain irq lock_promote_partial_write \
             lock_write_behind_commit id_order pinned_command lock_fill_waiter_evicted \
             lock_fill_match commands throughput lock_heat_far_drain heat_far_promote \
             heat_far_promote_drain lock_grow_redirected lock_resize_error_page lock_recopy_bound \
             far_drain_read_job far_drain_frame_reserve walker_hold_place walker_hold_wait_far \
             promote_load_grace
TOP_TESTS_ORDER = $(foreach t,$(TOP_TESTS_LONG),$(filter $(t),$(TOP_TESTS)) \
                    $(foreach r,$(TOP_SEED_RUNS),$(if $(filter $(t),$(call seed_test,$(r))), \
                      $(call seed_target,$(r))))) \
                  $(filter-out $(TOP_TESTS_LONG),$(TOP_TESTS)) \
                  $(foreach r,$(TOP_SEED_RUNS),$(if $(filter $(TOP_TESTS_LONG),$(call seed_test,$(r))),, \
                    $(call seed_target,$(r))))

# One make builds both testbenches side by side, each with TB_BUILD_JOBS
# compile jobs, and runs the tests of a variant as soon as its testbench is
# built. A testbench that fails to build fails every test of its variant.
.PHONY: test-top
test-top:
	@mkdir -p $(TB_BUILD)
	@rm -f $(TB_BUILD)/tb_summary.txt
	@$(MAKE) --no-print-directory -k -j$(TB_JOBS) \
	  $(foreach t,$(TOP_TESTS_ORDER),test-top-n-$(t) \
	    $(if $(filter $(t),$(TOP_TESTS_PENDING_F)),,test-top-f-$(t))) \
	  > $(TB_BUILD)/tb_summary.txt 2>&1; status=$$?; \
	for variant in n f; do \
	  if ! $(MAKE) --no-print-directory -q $(TB_BUILD)/tb_$$variant/Vhic_tb_top; then \
	    grep -E "^%Error|error:" $(TB_BUILD)/tb_summary.txt | head -n 20; \
	    echo "FAIL hic_top_$$variant build, see $(TB_BUILD)/tb_summary.txt"; status=1; \
	  fi; \
	done; \
	grep -E "^- Verilator: Walltime" $(TB_BUILD)/tb_summary.txt; \
	grep -E "^(PASS|FAIL) " $(TB_BUILD)/tb_summary.txt | sort -k2,2 -k3,3; \
	grep -E "^MEASURE " $(TB_BUILD)/tb_summary.txt | sort; \
	echo "top-level: $$(grep -c '^PASS ' $(TB_BUILD)/tb_summary.txt) passed," \
	  "$$(grep -c '^FAIL ' $(TB_BUILD)/tb_summary.txt) failed"; \
	exit $$status

TOP_PENDING_RUNS = $(foreach t,$(TOP_TESTS_PENDING) $(foreach r,$(TOP_SEED_RUNS_PENDING),$(call seed_target,$(r))), \
                     test-pending-n-$(t) test-pending-f-$(t)) \
                   $(addprefix test-top-f-,$(TOP_TESTS_PENDING_F))

.PHONY: test-top-pending
ifeq ($(strip $(TOP_PENDING_RUNS)),)
test-top-pending:
	@echo "top-level pending: no test is pending"
else
test-top-pending:
	@$(MAKE) --no-print-directory -j2 tb-build
	@rm -f $(TB_BUILD)/tb_pending_summary.txt
	@$(MAKE) --no-print-directory -k -j$(TB_JOBS) $(TOP_PENDING_RUNS) \
	  > $(TB_BUILD)/tb_pending_summary.txt 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL) " $(TB_BUILD)/tb_pending_summary.txt | sort -k2,2 -k3,3; \
	grep -E "^MEASURE " $(TB_BUILD)/tb_pending_summary.txt | sort; \
	echo "top-level pending: $$(grep -c '^PASS ' $(TB_BUILD)/tb_pending_summary.txt) passed," \
	  "$$(grep -c '^FAIL ' $(TB_BUILD)/tb_pending_summary.txt) failed"; \
	exit $$status
endif

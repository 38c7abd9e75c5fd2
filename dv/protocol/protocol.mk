# ============================================================================
# protocol.mk : lock table protocol models, target model
# ============================================================================

PROTOCOL_DIR   := dv/protocol
PROTOCOL_BUILD := build/protocol
MODEL_THREADS  ?= 8
MODEL_TIMEOUT  ?= 300

# ----------------------------------------------------------------------------
# Variants as model:scenario:fault
# ----------------------------------------------------------------------------

# The design as specified, every run must find no error.
MODEL_PASS := \
  hic_msg_copy:1:0 \
  hic_msg_copy:2:0 \
  hic_msg_promote:1:0 \
  hic_msg_promote:2:0 \
  hic_msg_promote:3:0 \
  hic_pipe:0:0

# Deliberate test faults, every run must end in a counterexample.
MODEL_FAIL := \
  hic_msg_copy:1:1 \
  hic_msg_copy:2:1 \
  hic_msg_copy:1:2 \
  hic_msg_copy:1:3 \
  hic_msg_copy:2:3 \
  hic_msg_copy:1:4 \
  hic_msg_copy:2:5 \
  hic_msg_copy:2:6 \
  hic_msg_promote:1:1 \
  hic_msg_promote:3:2 \
  hic_msg_promote:1:3 \
  hic_msg_promote:1:4 \
  hic_msg_promote:3:5 \
  hic_msg_promote:2:6 \
  hic_msg_promote:3:7 \
  hic_pipe:0:1 \
  hic_pipe:0:2 \
  hic_pipe:0:3 \
  hic_pipe:0:4 \
  hic_pipe:0:5 \
  hic_pipe:0:6 \
  hic_pipe:0:7 \
  hic_pipe:0:8

# ----------------------------------------------------------------------------
# Target
# ----------------------------------------------------------------------------

.PHONY: model
model:
	@command -v rumur >/dev/null 2>&1 || { echo "model: rumur not found (apt package rumur)" >&2; exit 1; }
	@command -v timeout >/dev/null 2>&1 || { echo "model: timeout not found" >&2; exit 1; }
	@mkdir -p $(PROTOCOL_BUILD)
	@rm -f $(PROTOCOL_BUILD)/summary.txt
	@status=0; \
	for run in $(MODEL_PASS:%=%:pass) $(MODEL_FAIL:%=%:fail); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  sh $(PROTOCOL_DIR)/run_model.sh $(PROTOCOL_DIR)/$$1.m $$2 $$3 $$4 \
	    $(PROTOCOL_BUILD) $(MODEL_THREADS) $(MODEL_TIMEOUT) || status=1; \
	done; \
	printf '%-28s %-6s %-8s %10s %7s  %s\n' variant expect result states time counterexample; \
	cat $(PROTOCOL_BUILD)/summary.txt; \
	exit $$status

# ============================================================================
# model.mk : Murphi models of the flow cache, target model
# ============================================================================

BUILD          ?= build
MURPHI_BUILD   := $(BUILD)/murphi
MURPHI_SOURCE  := dv/murphi
RUMUR          ?= rumur
MURPHI_CC      ?= cc
MURPHI_CFLAGS  := -O2 -mcx16
MURPHI_THREADS ?= 2
MURPHI_LIMIT   ?= 300

# ----------------------------------------------------------------------------
# Runs: name, model, constant overrides
# ----------------------------------------------------------------------------

# Each run must end with no error inside the time limit.
MURPHI_PASS := \
  messages_two_buckets \
  messages_one_bucket \
  pipeline_two_lines \
  pipeline_set_full

messages_two_buckets.model := flow_messages
messages_two_buckets.set   := PACKETS=2 TIME_MAX=0 SCANNER=0
messages_one_bucket.model  := flow_messages
messages_one_bucket.set    := PACKETS=2 SPLIT=3 FLUSH=0 FILL_ERRORS=0
pipeline_two_lines.model   := set_pipeline
pipeline_two_lines.set     := PACKETS=2
pipeline_set_full.model    := set_pipeline
pipeline_set_full.set      := LINES=1 FLOWS=2 SPLIT=1

# Each run restores one rejected design choice and must fail with its message.
MURPHI_FAIL := \
  reject_resolve_in_line_order \
  reject_no_forward \
  reject_write_stage_forward_only \
  reject_fill_table_at_read \
  reject_stall_in_place \
  reject_replay_in_place

reject_resolve_in_line_order.model   := flow_messages
reject_resolve_in_line_order.set     := PACKETS=2 SPLIT=3 FLUSH=0 FILL_ERRORS=0 MATCH_FIRST=0
reject_resolve_in_line_order.expect  := flow ended that a packet in flight would have continued
reject_no_forward.model              := set_pipeline
reject_no_forward.set                := LINES=1 FLOWS=2 SPLIT=1 FORWARD=0
reject_no_forward.expect             := decision on a stale copy of the set
reject_write_stage_forward_only.model  := set_pipeline
reject_write_stage_forward_only.set    := LINES=1 FLOWS=2 SPLIT=1 FORWARD=1
reject_write_stage_forward_only.expect := decision on a stale copy of the set
reject_fill_table_at_read.model      := set_pipeline
reject_fill_table_at_read.set        := LINES=1 FLOWS=2 SPLIT=1 FILL_AT_DECIDE=0
reject_fill_table_at_read.expect     := pending line has a fill
reject_stall_in_place.model          := set_pipeline
reject_stall_in_place.set            := LINES=1 FLOWS=2 SPLIT=1 STALL_IN_PLACE=1
reject_stall_in_place.expect         := deadlock
reject_replay_in_place.model         := set_pipeline
reject_replay_in_place.set           := LINES=1 FLOWS=2 SPLIT=1 REPLAY_YOUNGER=0
reject_replay_in_place.expect        := flow packets handed off out of order

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------

.PHONY: model model-tool

model-tool:
	@command -v $(RUMUR) >/dev/null 2>&1 || { echo "model: $(RUMUR) not found (apt package rumur)"; exit 1; }
	@mkdir -p $(MURPHI_BUILD)

.SECONDARY:

MURPHI_RUNS := $(addprefix $(MURPHI_BUILD)/,$(MURPHI_PASS) $(MURPHI_FAIL))

# Override NAME=VALUE rewrites the line "NAME : number;" of the copy.
$(addsuffix .m,$(MURPHI_RUNS)): $(MURPHI_BUILD)/%.m: $(MURPHI_SOURCE)/flow_messages.m $(MURPHI_SOURCE)/set_pipeline.m \
                     $(MURPHI_SOURCE)/model.mk | model-tool
	@cp $(MURPHI_SOURCE)/$($*.model).m $@.tmp
	@for pair in $($*.set); do \
	  name=$${pair%%=*}; value=$${pair#*=}; \
	  grep -Eq "^ *$$name *: *[0-9]+;" $@.tmp || { echo "model: no constant $$name in $($*.model).m"; exit 1; }; \
	  sed -E -i "s/^( *$$name *:) *[0-9]+;/\1 $$value;/" $@.tmp; \
	done
	@printf '%s\n' '$($*.expect)' > $(MURPHI_BUILD)/$*.expect
	@mv $@.tmp $@

$(MURPHI_RUNS): $(MURPHI_BUILD)/%: $(MURPHI_BUILD)/%.m | model-tool
	$(RUMUR) --threads $(MURPHI_THREADS) --output $@.c $<
	$(MURPHI_CC) $(MURPHI_CFLAGS) -o $@ $@.c -lpthread

model: model-tool $(MURPHI_RUNS)
	@set -u; status=0; \
	summary=$(MURPHI_BUILD)/summary.txt; : > $$summary; \
	for run in $(MURPHI_PASS); do \
	  start=$$(date +%s); \
	  timeout $(MURPHI_LIMIT) $(MURPHI_BUILD)/$$run > $(MURPHI_BUILD)/$$run.log 2>&1; code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' $(MURPHI_BUILD)/$$run.log | tail -1); \
	  if [ $$code -eq 0 ] && grep -q 'No error found' $(MURPHI_BUILD)/$$run.log; then \
	    result=pass; \
	  elif [ $$code -eq 124 ]; then \
	    result="FAIL (time-out)"; status=1; \
	  else \
	    result=FAIL; status=1; \
	  fi; \
	  printf '%-34s %-16s %6s s  %s\n' $$run "$$result" $$seconds "$$states" | tee -a $$summary; \
	done; \
	for run in $(MURPHI_FAIL); do \
	  start=$$(date +%s); \
	  timeout $(MURPHI_LIMIT) $(MURPHI_BUILD)/$$run > $(MURPHI_BUILD)/$$run.log 2>&1; code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  expect=$$(cat $(MURPHI_BUILD)/$$run.expect); \
	  if [ $$code -ne 0 ] && [ $$code -ne 124 ] && grep -qF "$$expect" $(MURPHI_BUILD)/$$run.log; then \
	    result="caught"; \
	  else \
	    result="FAIL (not caught)"; status=1; \
	  fi; \
	  printf '%-34s %-16s %6s s  %s\n' $$run "$$result" $$seconds "$$expect" | tee -a $$summary; \
	done; \
	exit $$status

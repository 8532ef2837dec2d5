# =============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# =============================================================================

SBY            ?= sby
FORMAL_DIR     := $(OBJ)/formal

# Every unit has a proof task and a cover task
FORMAL_UNITS   := qld_queues qld_out qld_ctxmem qld_share qld_sched
FORMAL_RUNS    := $(foreach unit,$(FORMAL_UNITS),$(unit)-prove $(unit)-cover) qld_share-totals

# Runs that finish within five minutes on one core. The bounded qld_sched
# proof takes ten to thirty minutes and runs in make formal only.
FORMAL_CI_RUNS := $(filter-out qld_sched-prove,$(FORMAL_RUNS))

# Property modules bound into the Verilator builds
FORMAL_SVA     := dv/formal/qld_queues_props.sv dv/formal/qld_out_props.sv \
                  dv/formal/qld_ctxmem_props.sv dv/formal/qld_share_credit_props.sv \
                  dv/formal/qld_share_props.sv dv/formal/qld_sched_props.sv

.PHONY: formal formal-ci $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS)) formal-broken

formal-ci: $(addprefix formal-,$(FORMAL_CI_RUNS)) formal-broken

# sby exits 0 only on PASS, so a failed, unknown, timed-out or broken run
# fails the target
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@unit=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	  start=$$(date +%s); \
	  TMPDIR=/tmp $(SBY) -f dv/formal/$$unit.sby -d $(FORMAL_DIR)/$* $$task > $(FORMAL_DIR)/$*.log 2>&1; \
	  status=$$?; \
	  grep -E "summary: (engine|successful|failed|reached|unreached)|DONE" $(FORMAL_DIR)/$*.log \
	    | sed 's/^SBY [0-9:]* //'; \
	  echo "formal $*: $$(grep -o 'DONE ([A-Z]*' $(FORMAL_DIR)/$*.log | tr -d '(' | cut -d' ' -f2) \
	    in $$(( $$(date +%s) - start )) s"; \
	  exit $$status

# -----------------------------------------------------------------------------
# Broken copies
# -----------------------------------------------------------------------------
# Each proof is run once more against a copy of the RTL with one line broken,
# and must then fail
FORMAL_BROKEN := qld_queues qld_out qld_ctxmem qld_share qld_sched

BROKEN_FILE_qld_queues := rtl/qld_queues.sv
BROKEN_SED_qld_queues  := /assign full\[q\] /s/(QUEUE_DEPTH)/(QUEUE_DEPTH - 1)/
BROKEN_FILE_qld_out    := rtl/qld_out.sv
BROKEN_SED_qld_out     := /in_order\[c\] = (ctx_info_i/s/ == next_seq_q/ != next_seq_q/
BROKEN_FILE_qld_ctxmem := rtl/qld_ctxmem.sv
BROKEN_SED_qld_ctxmem  := /assign chan_wr_hit = /s/ \&\& (chan_wr_tag_i.ctx == SELF)//
BROKEN_FILE_qld_share  := rtl/qld_share.sv
BROKEN_SED_qld_share   := /charge\[q\] = ev_issue_q/s/==/!=/
BROKEN_FILE_qld_sched  := rtl/qld_sched.sv
BROKEN_SED_qld_sched   := /assign cand_self\[c\] = /s/(!inflight_q\[c\] || cont_now\[c\])/1/

# The bounded task of each unit finds the fault, and qld_sched has only that one
broken_task = $(if $(filter qld_sched,$(1)),prove,bmc)

.PHONY: formal-broken $(addprefix formal-broken-,$(FORMAL_BROKEN))

formal-broken: $(addprefix formal-broken-,$(FORMAL_BROKEN))

$(addprefix formal-broken-,$(FORMAL_BROKEN)): formal-broken-%:
	@rm -rf $(FORMAL_DIR)/broken-$*
	@mkdir -p $(FORMAL_DIR)/broken-$*/dv
	@cp -r rtl $(FORMAL_DIR)/broken-$*/
	@cp -r dv/formal $(FORMAL_DIR)/broken-$*/dv/
	@sed -i '$(BROKEN_SED_$*)' $(FORMAL_DIR)/broken-$*/$(BROKEN_FILE_$*)
	@if cmp -s $(BROKEN_FILE_$*) $(FORMAL_DIR)/broken-$*/$(BROKEN_FILE_$*); then \
	  echo "formal broken-$*: the fault did not apply to $(BROKEN_FILE_$*)"; exit 1; fi
	@cd $(FORMAL_DIR)/broken-$* && start=$$(date +%s); \
	  TMPDIR=/tmp $(SBY) -f dv/formal/$*.sby -d run $(call broken_task,$*) > run.log 2>&1; \
	  status=$$?; \
	  grep -E "summary: +failed assertion" run.log | sed 's/^SBY [0-9:]* //' | head -3; \
	  if [ $$status = 2 ] && grep -q "DONE (FAIL" run.log; then \
	    echo "formal broken-$*: FAIL as expected in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "formal broken-$*: the broken copy was not caught"; exit 1; \
	  fi

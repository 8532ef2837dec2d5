# =============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# =============================================================================

SBY            ?= sby
FORMAL_DIR     := $(OBJ)/formal

# Every unit has a proof task and a cover task
FORMAL_UNITS   := qld_queues qld_out qld_ctxmem qld_share qld_sched
FORMAL_RUNS    := $(foreach unit,$(FORMAL_UNITS),$(unit)-prove $(unit)-cover) qld_share-totals

# Runs that finish within five minutes on one core
FORMAL_CI_RUNS := $(FORMAL_RUNS)

# Property modules bound into the Verilator builds
FORMAL_SVA     := dv/formal/qld_queues_props.sv dv/formal/qld_out_props.sv \
                  dv/formal/qld_ctxmem_props.sv dv/formal/qld_share_props.sv \
                  dv/formal/qld_sched_props.sv

.PHONY: formal formal-ci $(addprefix formal-,$(FORMAL_RUNS))

formal: $(addprefix formal-,$(FORMAL_RUNS))

formal-ci: $(addprefix formal-,$(FORMAL_CI_RUNS))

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

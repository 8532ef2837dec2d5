# =============================================================================
# mutants.mk : mutant runs and proofs from the mutant table
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv

# Units whose rows are run. A row of a unit left out here fails make
# mutants-counts, so CI lists every unit.
MUTANT_UNITS ?= qld_admit qld_cnu qld_cnu_stage qld_ctxmem qld_intake qld_llrmap qld_out qld_perm qld_queues \
                qld_rotator qld_sched qld_sched_bank qld_sched_stall qld_seq qld_share qld_vnu

# Rows of the listed units, all of them or with one status, as ID or as
# ID:VALUE with the value of one more column
mutant_rows   = $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" -v status="$(1)" -v column="$(2)" \
                  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep["rtl/" list[i] ".sv"] = 1 } \
                   !/^\#/ && $$1 != "id" && ($$2 in keep) && (status == "" || $$9 == status) \
                   { print $$1 (column == "" ? "" : ":" $$column) }' \
                  $(MUTANT_TABLE))
mutant_pick   = $(foreach row,$(1),$(if $(filter $(2),$(call $(3),$(lastword $(subst :, ,$(row))))),\
                  $(firstword $(subst :, ,$(row)))))

MUTANT_IDS        := $(call mutant_rows,)
MUTANT_EQUIVALENT := $(call mutant_rows,equivalent)
MUTANT_ALL        := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$1 }' $(MUTANT_TABLE))

# Executable that each test target runs
MUTANT_BIN_unit-cnu    = $(CNU_DIR)/Vtb_cnu
MUTANT_BIN_unit-perm   = $(PERM_DIR)/Vtb_perm
MUTANT_BIN_unit-vnu    = $(VNU_DIR)/Vtb_vnu
MUTANT_BIN_unit-sched  = $(SCHED_DIR)/Vtb_sched
MUTANT_BIN_unit-intake = $(INTAKE_DIR)/Vtb_intake
MUTANT_BIN_unit-llrmap = $(LLRMAP_DIR)/Vtb_llrmap
mutant_bin             = $(if $(filter top-%,$(1)),$(TOP_BIN_$(patsubst top-%,%,$(1))),$(MUTANT_BIN_$(1)))

# Build of dv/builds.mk at which each unit is proved
MUTANT_PROOF_BUILD         ?= z64
MUTANT_PROOF_BUILD_qld_cnu ?= layout
MUTANT_PROOF_BUILD_qld_vnu ?= layout
mutant_proof_build          = $(or $(MUTANT_PROOF_BUILD_$(basename $(notdir $(1)))),$(MUTANT_PROOF_BUILD))
mutant_file                 = $(shell awk -F'\t' -v id="$(1)" '!/^\#/ && $$1 == id { print $$2 }' $(MUTANT_TABLE))

.PHONY: mutants mutants-ci mutants-counts mutants-record mutant-print-bin $(addprefix mutant-,$(MUTANT_ALL)) \
        $(addprefix mutant-prove-,$(MUTANT_ALL))

# Every row of the listed units against its test
mutants: $(addprefix mutant-,$(MUTANT_IDS))

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# Equivalent rows by their proofs, every other row against its test. Under
# make -j the longest start first: the qld_cnu proofs, which have many
# partitions, then the other proofs, then the rows of the default build and of
# the unit testbenches, then the other rows. A proof taken from the record
# ends at once.
mutant_same        = $(1)
mutant_long        = $(if $(filter unit-%,$(1)),unit,$(call mutant_bin,$(1)))
MUTANT_RUN_TESTS  := $(filter-out $(addsuffix :%,$(MUTANT_EQUIVALENT)),$(call mutant_rows,,8))
MUTANT_RUN        := $(foreach row,$(MUTANT_RUN_TESTS),$(firstword $(subst :, ,$(row))))
MUTANT_PROVE_LONG := $(call mutant_pick,$(call mutant_rows,equivalent,2),rtl/qld_cnu.sv,mutant_same)
MUTANT_RUN_LONG   := $(call mutant_pick,$(MUTANT_RUN_TESTS),$(OBJ)/qld_sim unit,mutant_long)
MUTANT_PROVE      := $(addprefix mutant-prove-,$(MUTANT_PROVE_LONG) \
                       $(filter-out $(MUTANT_PROVE_LONG),$(MUTANT_EQUIVALENT)))
MUTANT_CI         := $(MUTANT_PROVE) \
                     $(addprefix mutant-,$(MUTANT_RUN_LONG)) \
                     $(addprefix mutant-,$(filter-out $(MUTANT_RUN_LONG),$(MUTANT_RUN)))

mutants-ci: $(MUTANT_CI)

# A run fails in CI when its row is listed with any status but these two,
# whatever the test did
MUTANT_ACCEPT ?=

mutants-ci: MUTANT_ACCEPT = killed waived

# An equivalent row is taken from dv/mutants/proofs.tsv while the record still
# matches it, and proved again otherwise. Only mutants-record writes the record,
# and only after a passing proof.
MUTANT_PROOFS ?= prove

mutants-ci: MUTANT_PROOFS = use
mutants-record: MUTANT_PROOFS = record

mutants-record: $(MUTANT_PROVE)

# One line of counts over the whole table, from the result that each row left
# in OBJ/mutants/ID/status, then one line for every row that was not killed or
# proved. A row of a unit missing from MUTANT_UNITS is counted as left out and
# fails the target, as a row without an accepted result does.
mutants-counts:
	@awk -F'\t' -v units="$(MUTANT_UNITS)" -v dir="$(OBJ)/mutants" ' \
	  BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep["rtl/" list[i] ".sv"] = 1 } \
	  /^#/ || $$1 == "id" { next } \
	  { rows++; result = ""; path = dir "/" $$1 "/status" } \
	  !($$2 in keep) { left++; lines = lines sprintf("  %s (%s): left out by MUTANT_UNITS\n", $$1, $$2); next } \
	  { if ((getline result < path) > 0) close(path) } \
	  $$9 == "killed" && result == "killed" { killed++; next } \
	  $$9 == "equivalent" && result == "recorded" { recorded++; next } \
	  $$9 == "equivalent" && result == "proved" { proved++; next } \
	  $$9 == "waived" && result == "killed" { killed++; note = "killed, so the waiver can be dropped" } \
	  $$9 == "waived" && result == "survived" { waived++; note = "survived" } \
	  $$9 != "waived" || (result != "killed" && result != "survived") \
	    { failed++; note = (result == "" ? "no result" : "result " result) ", not accepted" } \
	  { lines = lines sprintf("  %s (%s, %s): %s row, %s\n", $$1, $$2, $$8, $$9, note) } \
	  END { printf "mutants: %d rows, %d killed, %d equivalent (%d from the record, %d proved), %d waived, %d failed%s\n", \
	          rows, killed, recorded + proved, recorded, proved, waived, failed, left ? sprintf(", %d left out", left) : ""; \
	        printf "%s", lines; exit (failed + left > 0) }' \
	  $(MUTANT_TABLE)

$(addprefix mutant-,$(MUTANT_ALL)): mutant-%:
	MUTANT_ACCEPT="$(MUTANT_ACCEPT)" bash dv/mutants/run.sh $*

# The result file of a proof sits where run.sh leaves the result of a run
$(addprefix mutant-prove-,$(MUTANT_ALL)): mutant-prove-%:
	@mkdir -p $(OBJ)/mutants/$* && rm -f $(OBJ)/mutants/$*/status
	@MUTANT_PROOFS=$(MUTANT_PROOFS) bash dv/mutants/prove.sh $* $(call mutant_proof_build,$(call mutant_file,$*)) \
	  | tee $(OBJ)/mutants/$*/proof.log; code=$${PIPESTATUS[0]}; \
	  if (( code != 0 )); then result=not-proved; \
	  elif grep -q '^mutant $*: equivalent, taken from ' $(OBJ)/mutants/$*/proof.log; then result=recorded; \
	  else result=proved; fi; \
	  echo $$result > $(OBJ)/mutants/$*/status; exit $$code

mutant-print-bin:
	@echo $(call mutant_bin,$(MUTANT_TEST))

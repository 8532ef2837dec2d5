# =============================================================================
# mutants.mk : mutant runs and proofs from the mutant table
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv

# Units whose rows are all killed, proved equivalent or waived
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
MUTANT_KILLED     := $(call mutant_rows,killed)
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

.PHONY: mutants mutants-ci mutants-record mutant-print-bin $(addprefix mutant-,$(MUTANT_ALL)) \
        $(addprefix mutant-prove-,$(MUTANT_ALL))

# Every row of the listed units against its test
mutants: $(addprefix mutant-,$(MUTANT_IDS))

# Killed rows against their tests and equivalent rows by their proofs. Under
# make -j the longest start first: the qld_cnu proofs, which have many
# partitions, then the other proofs, then the rows of the default build and of
# the unit testbenches, then the other rows. A proof taken from the record
# ends at once.
mutant_same         = $(1)
mutant_long         = $(if $(filter unit-%,$(1)),unit,$(call mutant_bin,$(1)))
MUTANT_PROVE_LONG  := $(call mutant_pick,$(call mutant_rows,equivalent,2),rtl/qld_cnu.sv,mutant_same)
MUTANT_KILLED_LONG := $(call mutant_pick,$(call mutant_rows,killed,8),$(OBJ)/qld_sim unit,mutant_long)
MUTANT_CI          := $(addprefix mutant-prove-,$(MUTANT_PROVE_LONG)) \
                      $(addprefix mutant-prove-,$(filter-out $(MUTANT_PROVE_LONG),$(MUTANT_EQUIVALENT))) \
                      $(addprefix mutant-,$(MUTANT_KILLED_LONG)) \
                      $(addprefix mutant-,$(filter-out $(MUTANT_KILLED_LONG),$(MUTANT_KILLED)))

mutants-ci: $(MUTANT_CI)

# An equivalent row is taken from dv/mutants/proofs.tsv while the record still
# matches it, and proved again otherwise. Only mutants-record writes the record,
# and only after a passing proof.
MUTANT_PROOFS ?= prove

mutants-ci: MUTANT_PROOFS = use
mutants-record: MUTANT_PROOFS = record

mutants-record: $(addprefix mutant-prove-,$(MUTANT_PROVE_LONG)) \
                $(addprefix mutant-prove-,$(filter-out $(MUTANT_PROVE_LONG),$(MUTANT_EQUIVALENT)))

$(addprefix mutant-,$(MUTANT_ALL)): mutant-%:
	bash dv/mutants/run.sh $*

$(addprefix mutant-prove-,$(MUTANT_ALL)): mutant-prove-%:
	MUTANT_PROOFS=$(MUTANT_PROOFS) bash dv/mutants/prove.sh $* $(call mutant_proof_build,$(call mutant_file,$*))

mutant-print-bin:
	@echo $(call mutant_bin,$(MUTANT_TEST))

# =============================================================================
# mutants.mk : mutant runs from the mutant table
# =============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv

# Units whose own tests pass. A unit's rows join the mutants target here.
MUTANT_UNITS ?= qld_cnu qld_perm qld_rotator qld_vnu

MUTANT_IDS   := $(shell awk -F'\t' -v units="$(MUTANT_UNITS)" \
                  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep["rtl/" list[i] ".sv"] = 1 } \
                   !/^\#/ && $$1 != "id" && ($$2 in keep) { print $$1 }' $(MUTANT_TABLE))
MUTANT_ALL   := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" { print $$1 }' $(MUTANT_TABLE))

# Executable that each test target runs
MUTANT_BIN_unit-cnu  = $(CNU_DIR)/Vtb_cnu
MUTANT_BIN_unit-perm = $(PERM_DIR)/Vtb_perm
MUTANT_BIN_unit-vnu  = $(VNU_DIR)/Vtb_vnu
mutant_bin           = $(if $(filter top-%,$(1)),$(TOP_BIN_$(patsubst top-%,%,$(1))),$(MUTANT_BIN_$(1)))

.PHONY: mutants mutant-print-bin $(addprefix mutant-,$(MUTANT_ALL))

mutants: $(addprefix mutant-,$(MUTANT_IDS))

$(addprefix mutant-,$(MUTANT_ALL)): mutant-%:
	bash dv/mutants/run.sh $*

mutant-print-bin:
	@echo $(call mutant_bin,$(MUTANT_TEST))

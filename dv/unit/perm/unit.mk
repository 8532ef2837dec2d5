# =============================================================================
# unit.mk : qld_perm unit test
# =============================================================================

PERM_DIR  := $(OBJ)/unit/perm
PERM_SRC  := rtl/qld_pkg.sv rtl/qld_rotator.sv rtl/qld_perm.sv \
             dv/unit/perm/perm_bench.sv dv/unit/perm/tb_perm.sv

UNIT_TESTS += unit-perm

.PHONY: unit-perm

$(PERM_DIR)/Vtb_perm: $(PERM_SRC) rtl/qld_assert.svh dv/unit/perm/unit.mk dv/unit/unit.mk
	$(call unit_verilate,tb_perm,$(PERM_DIR),--binary,$(PERM_SRC))

unit-perm: $(PERM_DIR)/Vtb_perm
	$(call unit_run,perm,$(PERM_DIR)/Vtb_perm,$(PERM_DIR)/run.log)

# =============================================================================
# unit.mk : qld_intake unit test
# =============================================================================

INTAKE_DIR := $(OBJ)/unit/intake
INTAKE_SRC := rtl/qld_pkg.sv rtl/qld_queues.sv rtl/qld_intake.sv dv/unit/intake/intake_bench.sv \
              dv/unit/intake/tb_intake.sv \
              dv/formal/qld_queues_props.sv

UNIT_TESTS += unit-intake

.PHONY: unit-intake

$(INTAKE_DIR)/Vtb_intake: $(INTAKE_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh rtl/qld_lint.vlt dv/unit/intake/unit.mk \
                          dv/unit/unit.mk
	$(call unit_verilate,tb_intake,$(INTAKE_DIR),--binary -Idv/formal,rtl/qld_lint.vlt $(INTAKE_SRC))

unit-intake: $(INTAKE_DIR)/Vtb_intake
	$(call unit_run,intake,$(INTAKE_DIR)/Vtb_intake,$(INTAKE_DIR)/run.log)

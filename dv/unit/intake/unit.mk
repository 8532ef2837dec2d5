# =============================================================================
# unit.mk : qld_intake unit test
# =============================================================================

INTAKE_DIR := $(OBJ)/unit/intake
INTAKE_SRC := rtl/qld_pkg.sv rtl/qld_queues.sv rtl/qld_intake.sv dv/unit/intake/intake_bench.sv \
              dv/unit/intake/tb_intake.sv \
              dv/formal/qld_queues_props.sv

UNIT_TESTS += unit-intake

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
INTAKE_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-intake

$(INTAKE_DIR)/Vtb_intake: $(INTAKE_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh rtl/qld_lint.vlt dv/unit/intake/unit.mk
	@mkdir -p $(INTAKE_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(INTAKE_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl -Idv/formal --top-module tb_intake --Mdir $(INTAKE_DIR) \
	  -o Vtb_intake -j $(JOBS) rtl/qld_lint.vlt $(INTAKE_SRC)

# The summary line is printed last, after any simulator messages
unit-intake: $(INTAKE_DIR)/Vtb_intake
	@$(INTAKE_DIR)/Vtb_intake +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-intake) > $(INTAKE_DIR)/run.log 2>&1; \
	  status=$$?; grep -v '^intake: [0-9]' $(INTAKE_DIR)/run.log; \
	  grep '^intake: [0-9]' $(INTAKE_DIR)/run.log || echo 'intake: 0 passed, 1 failed'; \
	  exit $$status

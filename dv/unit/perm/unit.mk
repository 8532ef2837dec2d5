# =============================================================================
# unit.mk : qld_perm unit test
# =============================================================================

PERM_DIR  := $(OBJ)/unit/perm
PERM_SRC  := rtl/qld_pkg.sv rtl/qld_rotator.sv rtl/qld_perm.sv \
             dv/unit/perm/perm_bench.sv dv/unit/perm/tb_perm.sv

UNIT_TESTS += unit-perm

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
PERM_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-perm

$(PERM_DIR)/Vtb_perm: $(PERM_SRC) rtl/qld_assert.svh dv/unit/perm/unit.mk
	@mkdir -p $(PERM_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(PERM_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl --top-module tb_perm --Mdir $(PERM_DIR) \
	  -o Vtb_perm -j $(JOBS) $(PERM_SRC)

# The summary line is printed last, after any simulator messages
unit-perm: $(PERM_DIR)/Vtb_perm
	@$(PERM_DIR)/Vtb_perm +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-perm) > $(PERM_DIR)/run.log 2>&1; \
	  status=$$?; grep -v '^perm: [0-9]' $(PERM_DIR)/run.log; \
	  grep '^perm: [0-9]' $(PERM_DIR)/run.log || echo 'perm: 0 passed, 1 failed'; \
	  exit $$status

# =============================================================================
# unit.mk : qld_vnu unit test
# =============================================================================

VNU_DIR := $(OBJ)/unit/vnu
VNU_SRC := rtl/qld_pkg.sv rtl/qld_vnu.sv dv/unit/vnu/vnu_bench.sv dv/unit/vnu/tb_vnu.sv

UNIT_TESTS += unit-vnu

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
VNU_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-vnu

$(VNU_DIR)/Vtb_vnu: $(VNU_SRC) rtl/qld_assert.svh dv/unit/vnu/unit.mk
	@mkdir -p $(VNU_DIR)
	$(VERILATOR) --binary --timing --timescale 1ns/1ps --assert -Wall $(VNU_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl --top-module tb_vnu --Mdir $(VNU_DIR) \
	  -o Vtb_vnu -j $(JOBS) $(VNU_SRC)

# The summary line is printed last, after any simulator messages
unit-vnu: $(VNU_DIR)/Vtb_vnu
	@$(VNU_DIR)/Vtb_vnu +verilator+rand+reset+2 +verilator+quiet > $(VNU_DIR)/run.log 2>&1; \
	  status=$$?; grep -v '^vnu: [0-9]' $(VNU_DIR)/run.log; \
	  grep '^vnu: [0-9]' $(VNU_DIR)/run.log || echo 'vnu: 0 passed, 1 failed'; \
	  exit $$status

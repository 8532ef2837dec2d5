# =============================================================================
# unit.mk : qld_llrmap unit test
# =============================================================================

LLRMAP_DIR := $(OBJ)/unit/llrmap
LLRMAP_SRC := rtl/qld_pkg.sv rtl/qld_ram_sp.sv rtl/qld_llrmap.sv rtl/qld_ctxmem.sv \
              dv/unit/llrmap/llrmap_bench.sv dv/unit/llrmap/tb_llrmap.sv \
              dv/formal/qld_ctxmem_props.sv

UNIT_TESTS += unit-llrmap

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
LLRMAP_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-llrmap

$(LLRMAP_DIR)/Vtb_llrmap: $(LLRMAP_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh rtl/qld_lint.vlt dv/unit/llrmap/unit.mk
	@mkdir -p $(LLRMAP_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(LLRMAP_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl -Idv/formal --top-module tb_llrmap --Mdir $(LLRMAP_DIR) \
	  -o Vtb_llrmap -j $(JOBS) rtl/qld_lint.vlt $(LLRMAP_SRC)

# The summary line is printed last, after any simulator messages
unit-llrmap: $(LLRMAP_DIR)/Vtb_llrmap
	@$(LLRMAP_DIR)/Vtb_llrmap +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-llrmap) > $(LLRMAP_DIR)/run.log 2>&1; \
	  status=$$?; grep -v '^llrmap: [0-9]' $(LLRMAP_DIR)/run.log; \
	  grep '^llrmap: [0-9]' $(LLRMAP_DIR)/run.log || echo 'llrmap: 0 passed, 1 failed'; \
	  exit $$status

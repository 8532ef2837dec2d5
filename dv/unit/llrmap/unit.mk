# =============================================================================
# unit.mk : qld_llrmap unit test
# =============================================================================

LLRMAP_DIR := $(OBJ)/unit/llrmap
LLRMAP_SRC := rtl/qld_pkg.sv rtl/qld_ram_sp.sv rtl/qld_llrmap.sv rtl/qld_ctxmem.sv \
              dv/unit/llrmap/llrmap_bench.sv dv/unit/llrmap/tb_llrmap.sv \
              dv/formal/qld_ctxmem_props.sv

UNIT_TESTS += unit-llrmap

.PHONY: unit-llrmap

$(LLRMAP_DIR)/Vtb_llrmap: $(LLRMAP_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh rtl/qld_lint.vlt dv/unit/llrmap/unit.mk \
                          dv/unit/unit.mk
	$(call unit_verilate,tb_llrmap,$(LLRMAP_DIR),--binary -Idv/formal,rtl/qld_lint.vlt $(LLRMAP_SRC))

unit-llrmap: $(LLRMAP_DIR)/Vtb_llrmap
	$(call unit_run,llrmap,$(LLRMAP_DIR)/Vtb_llrmap,$(LLRMAP_DIR)/run.log)

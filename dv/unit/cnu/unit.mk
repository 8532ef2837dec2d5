# =============================================================================
# unit.mk : qld_cnu unit test
# =============================================================================

CNU_DIR  := $(OBJ)/unit/cnu
CNU_SRC  := rtl/qld_pkg.sv rtl/qld_cnu_stage.sv rtl/qld_cnu.sv dv/unit/cnu/cnu_bench.sv dv/unit/cnu/tb_cnu.sv
CNU_MAIN := dv/unit/cnu/tb_cnu.cpp

UNIT_TESTS += unit-cnu

.PHONY: unit-cnu

$(CNU_DIR)/Vtb_cnu: $(CNU_SRC) $(CNU_MAIN) rtl/qld_assert.svh dv/unit/cnu/unit.mk dv/unit/unit.mk
	$(call unit_verilate,tb_cnu,$(CNU_DIR),--cc --exe --build --unroll-count 4,$(CNU_SRC) $(abspath $(CNU_MAIN)))

unit-cnu: $(CNU_DIR)/Vtb_cnu
	$(CNU_DIR)/Vtb_cnu +verilator+rand+reset+2 $(call cover_file,unit-cnu)

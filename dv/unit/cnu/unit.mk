# =============================================================================
# unit.mk : qld_cnu unit test
# =============================================================================

CNU_DIR  := $(OBJ)/unit/cnu
CNU_SRC  := rtl/qld_pkg.sv rtl/qld_cnu_stage.sv rtl/qld_cnu.sv dv/unit/cnu/cnu_bench.sv dv/unit/cnu/tb_cnu.sv
CNU_MAIN := dv/unit/cnu/tb_cnu.cpp

UNIT_TESTS += unit-cnu

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
CNU_WAIVERS ?= -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-cnu

$(CNU_DIR)/Vtb_cnu: $(CNU_SRC) $(CNU_MAIN) dv/unit/cnu/unit.mk
	@mkdir -p $(CNU_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --cc --exe --build --timing --timescale 1ns/1ps --assert -Wall $(CNU_WAIVERS) \
	  --x-assign unique --x-initial unique --unroll-count 4 -Irtl --top-module tb_cnu --Mdir $(CNU_DIR) \
	  -o Vtb_cnu -j $(JOBS) $(CNU_SRC) $(abspath $(CNU_MAIN))

unit-cnu: $(CNU_DIR)/Vtb_cnu
	$(CNU_DIR)/Vtb_cnu +verilator+rand+reset+2 $(call cover_file,unit-cnu)

# =============================================================================
# unit.mk : qld_vnu unit test, and qld_seq feeding qld_vnu
# =============================================================================

VNU_DIR := $(OBJ)/unit/vnu
VNU_SRC := rtl/qld_pkg.sv rtl/qld_vnu.sv dv/unit/vnu/vnu_bench.sv dv/unit/vnu/tb_vnu.sv
SEQ_DIR := $(OBJ)/unit/seq
SEQ_SRC := rtl/qld_pkg.sv rtl/qld_ram_sp.sv rtl/qld_seq.sv rtl/qld_vnu.sv dv/unit/vnu/tb_seq.sv

UNIT_TESTS += unit-vnu

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
VNU_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

.PHONY: unit-vnu

$(VNU_DIR)/Vtb_vnu: $(VNU_SRC) rtl/qld_assert.svh dv/unit/vnu/unit.mk
	@mkdir -p $(VNU_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(VNU_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl --top-module tb_vnu --Mdir $(VNU_DIR) \
	  -o Vtb_vnu -j $(JOBS) $(VNU_SRC)

$(SEQ_DIR)/Vtb_seq: $(SEQ_SRC) rtl/qld_assert.svh dv/unit/vnu/unit.mk
	@mkdir -p $(SEQ_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(VNU_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl --top-module tb_seq --Mdir $(SEQ_DIR) \
	  -o Vtb_seq -j $(JOBS) $(SEQ_SRC)

# The summary lines are printed last, after any simulator messages
unit-vnu: $(VNU_DIR)/Vtb_vnu $(SEQ_DIR)/Vtb_seq
	@$(VNU_DIR)/Vtb_vnu +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-vnu) > $(VNU_DIR)/run.log 2>&1; \
	  vnu_status=$$?; \
	  $(SEQ_DIR)/Vtb_seq +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-seq) > $(SEQ_DIR)/run.log 2>&1; \
	  seq_status=$$?; \
	  grep -v '^vnu: [0-9]' $(VNU_DIR)/run.log; grep -v '^seq: [0-9]' $(SEQ_DIR)/run.log; \
	  grep '^vnu: [0-9]' $(VNU_DIR)/run.log || echo 'vnu: 0 passed, 1 failed'; \
	  grep '^seq: [0-9]' $(SEQ_DIR)/run.log || echo 'seq: 0 passed, 1 failed'; \
	  test $$vnu_status -eq 0 && test $$seq_status -eq 0

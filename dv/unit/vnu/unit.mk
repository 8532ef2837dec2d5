# =============================================================================
# unit.mk : qld_vnu unit test, and qld_seq feeding qld_vnu
# =============================================================================

VNU_DIR := $(OBJ)/unit/vnu
VNU_SRC := rtl/qld_pkg.sv rtl/qld_vnu.sv dv/unit/vnu/vnu_bench.sv dv/unit/vnu/tb_vnu.sv
SEQ_DIR := $(OBJ)/unit/seq
SEQ_SRC := rtl/qld_pkg.sv rtl/qld_ram_sp.sv rtl/qld_seq.sv rtl/qld_vnu.sv dv/unit/vnu/tb_seq.sv

UNIT_TESTS += unit-vnu

.PHONY: unit-vnu

$(VNU_DIR)/Vtb_vnu: $(VNU_SRC) rtl/qld_assert.svh dv/unit/vnu/unit.mk dv/unit/unit.mk
	$(call unit_verilate,tb_vnu,$(VNU_DIR),--binary,$(VNU_SRC))

$(SEQ_DIR)/Vtb_seq: $(SEQ_SRC) rtl/qld_assert.svh dv/unit/vnu/unit.mk dv/unit/unit.mk
	$(call unit_verilate,tb_seq,$(SEQ_DIR),--binary,$(SEQ_SRC))

unit-vnu: $(VNU_DIR)/Vtb_vnu $(SEQ_DIR)/Vtb_seq
	$(call unit_run,vnu,$(VNU_DIR)/Vtb_vnu,$(VNU_DIR)/run.log)
	$(call unit_run,seq,$(SEQ_DIR)/Vtb_seq,$(SEQ_DIR)/run.log)

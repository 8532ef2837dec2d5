# =============================================================================
# unit.mk : qld_sched unit test
# =============================================================================

SCHED_DIR := $(OBJ)/unit/sched
SCHED_SRC := rtl/qld_pkg.sv rtl/qld_share_credit.sv rtl/qld_share.sv rtl/qld_sched_bank.sv rtl/qld_sched_stall.sv \
             rtl/qld_admit.sv \
             rtl/qld_sched.sv \
             dv/unit/sched/sched_bench.sv \
             dv/unit/sched/tb_sched.sv \
             dv/formal/qld_share_credit_props.sv dv/formal/qld_share_props.sv \
             dv/formal/qld_sched_props.sv
SCHED_VLT := rtl/qld_lint.vlt dv/unit/sched/sched.vlt

UNIT_TESTS += unit-sched

# The bench's stimulus becomes one coroutine of about 16 MB of C++. It is
# compiled at -O0, because it takes six minutes at -Os and under one at -O0,
# while the run only grows from about 15 s to about 70 s.
SCHED_OPT := --MAKEFLAGS OPT_FAST=-O0

.PHONY: unit-sched

$(SCHED_DIR)/Vtb_sched: $(SCHED_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh $(SCHED_VLT) dv/unit/sched/unit.mk \
                        dv/unit/unit.mk
	$(call unit_verilate,tb_sched,$(SCHED_DIR),--binary -Idv/formal $(SCHED_OPT),$(SCHED_VLT) $(SCHED_SRC))

# Admission tiers against their reference, qld_admit alone
ADMIT_SRC := rtl/qld_pkg.sv rtl/qld_admit.sv dv/unit/sched/admit_bench.sv dv/unit/sched/tb_admit.sv

$(SCHED_DIR)/Vtb_admit: $(ADMIT_SRC) rtl/qld_assert.svh $(SCHED_VLT) dv/unit/sched/unit.mk dv/unit/unit.mk
	$(call unit_verilate,tb_admit,$(SCHED_DIR)/admit,--binary,$(SCHED_VLT) $(ADMIT_SRC),../Vtb_admit)

# The qld_sched bench, the longer one, runs only once qld_admit passes
unit-sched: $(SCHED_DIR)/Vtb_sched $(SCHED_DIR)/Vtb_admit
	$(call unit_run,admit,$(SCHED_DIR)/Vtb_admit,$(SCHED_DIR)/admit.log)
	$(call unit_run,sched,$(SCHED_DIR)/Vtb_sched,$(SCHED_DIR)/run.log)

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

UNIT_TESTS += unit-sched

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
SCHED_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD

# The bench's stimulus becomes one coroutine of about 16 MB of C++. It is
# compiled at -O0, because it takes six minutes at -Os and under one at -O0,
# while the run only grows from about 15 s to about 70 s.
SCHED_OPT := --MAKEFLAGS OPT_FAST=-O0

.PHONY: unit-sched

$(SCHED_DIR)/Vtb_sched: $(SCHED_SRC) rtl/qld_assert.svh dv/formal/qld_prop.svh rtl/qld_lint.vlt dv/unit/sched/sched.vlt \
                        dv/unit/sched/unit.mk
	@mkdir -p $(SCHED_DIR)
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(SCHED_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl -Idv/formal --top-module tb_sched --Mdir $(SCHED_DIR) \
	  -o Vtb_sched -j $(JOBS) $(SCHED_OPT) rtl/qld_lint.vlt dv/unit/sched/sched.vlt $(SCHED_SRC)

# Admission tiers against their reference, qld_admit alone
ADMIT_SRC := rtl/qld_pkg.sv rtl/qld_admit.sv dv/unit/sched/admit_bench.sv dv/unit/sched/tb_admit.sv

$(SCHED_DIR)/Vtb_admit: $(ADMIT_SRC) rtl/qld_assert.svh rtl/qld_lint.vlt dv/unit/sched/sched.vlt \
                        dv/unit/sched/unit.mk
	@mkdir -p $(SCHED_DIR)/admit
	$(VERILATOR) $(COVER_VFLAGS) --binary --timing --timescale 1ns/1ps --assert -Wall $(SCHED_WAIVERS) \
	  --x-assign unique --x-initial unique -Irtl --top-module tb_admit --Mdir $(SCHED_DIR)/admit \
	  -o ../Vtb_admit -j $(JOBS) rtl/qld_lint.vlt dv/unit/sched/sched.vlt $(ADMIT_SRC)

# The summary lines are printed last, after any simulator messages
unit-sched: $(SCHED_DIR)/Vtb_sched $(SCHED_DIR)/Vtb_admit
	@$(SCHED_DIR)/Vtb_admit +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-admit) > $(SCHED_DIR)/admit.log 2>&1; \
	  status=$$?; grep -v '^admit: [0-9]' $(SCHED_DIR)/admit.log; \
	  grep '^admit: [0-9]' $(SCHED_DIR)/admit.log || echo 'admit: 0 passed, 1 failed'; \
	  test $$status = 0
	@$(SCHED_DIR)/Vtb_sched +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-sched) > $(SCHED_DIR)/run.log 2>&1; \
	  status=$$?; grep -v '^sched: [0-9]' $(SCHED_DIR)/run.log; \
	  grep '^sched: [0-9]' $(SCHED_DIR)/run.log || echo 'sched: 0 passed, 1 failed'; \
	  exit $$status

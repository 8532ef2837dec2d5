# =============================================================================
# cover.mk : code and functional coverage over the CI tests
# =============================================================================

COVER        ?= 0
COV_OBJ      := $(OBJ)/cover
COV_BIND     := $(sort $(wildcard dv/cover/*.sv))
COV_FLAGS    := --coverage-line --coverage-user
COV_TARGET   := 90
COV_MISSES   := dv/cover/known_misses.txt
COV_EXCLUDE  := dv/cover/exclude.txt
COV_UNITS    := $(filter-out rtl/qld_pkg.sv,$(TB_RTL))
COV_LCOV     := lcov --quiet --rc branch_coverage=1 --ignore-errors inconsistent,unused

# Coverage runs reuse every build and test rule with OBJ moved under obj/cover
ifeq ($(COVER),1)
TB_VFLAGS    += $(COV_FLAGS)
TB_SRC       += $(abspath $(COV_BIND))
COVER_VFLAGS  = $(COV_FLAGS)
cover_file    = +verilator+coverage+file+$(OBJ)/data/$(1).dat

$(OBJ)/qld_sim $(TB_SIM_Z64) $(TB_SIM_Z64C3) $(TB_SIM_Z64C4) $(TB_SIM_Z128) $(TB_SIM_LAYOUT) \
  $(TB_SIM_LAYOUT_ROWS4): $(COV_BIND)
endif

# -----------------------------------------------------------------------------
# Top-level tests added for coverage, run by make test as well
# -----------------------------------------------------------------------------
COV_NAMES    :=

# Holds 2 and 3 in flight together, columns of three and four slots
COV_NAMES    += z64-hold23
TOP_BIN_z64-hold23   := $(TB_SIM_Z64)
TOP_ARGS_z64-hold23  := --code t_hold2_z64.qct --code2 t_hold3_z64.qct --rber 3e-2 --iter-cap 12 \
                        --queues 4 --latency-queues 3 --full-out --bp 0.2 --frames 16 --seed 211

# QUANTUM at its top value. A round needs 131,070 issued slots, more than the
# run issues, so both deficits rest at the debt limit and the keys stay in range
COV_NAMES    += z64-quantum-max
TOP_BIN_z64-quantum-max  := $(TB_SIM_Z64)
TOP_ARGS_z64-quantum-max := --code r889_z64.qct --rber 4e-3 --queues 2 --weights 1,1 --quantum 65535 \
                            --frames 16 --seed 223

# A lone weight-1 queue with a debt limit of 0 has every charge forgiven, so
# its first round lifts its deficit to 40,000 slots and both keys saturate high
COV_NAMES    += z64-deficit-high
TOP_BIN_z64-deficit-high  := $(TB_SIM_Z64)
TOP_ARGS_z64-deficit-high := --code r889_z64.qct --rber 2e-2 --iter-cap 60 --queues 1 --quantum 40000 \
                             --share-limit 65535,0 --frames 6 --seed 227

# A lone weight-1 queue waits 65,535 issued slots for its first round, and a
# debt limit of 65,535 lets its deficit fall past -32,768, so both keys
# saturate low
COV_NAMES    += z64-deficit-low
TOP_BIN_z64-deficit-low   := $(TB_SIM_Z64)
TOP_ARGS_z64-deficit-low  := --code r889_z64.qct --rber 2e-2 --iter-cap 60 --queues 1 --quantum 65535 \
                             --share-limit 640,65535 --frames 5 --seed 229

$(foreach name,$(COV_NAMES),$(eval $(call top_rule,$(name))))

TOP_TESTS    += $(addprefix top-,$(COV_NAMES))
COV_TESTS    := $(filter-out unit-model,$(UNIT_TESTS)) $(TOP_TESTS)

.PHONY: coverage cover-run cover-report cover-admit

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Every test runs even when another fails, and the report is made from what
# was written. A failed test or a missing data file still fails the target.
coverage:
	@command -v lcov > /dev/null || { echo "error: lcov not found (Debian package lcov)" >&2; exit 1; }
	@start=$$SECONDS; status=0; \
	  $(MAKE) --no-print-directory cover-run || status=1; \
	  $(MAKE) --no-print-directory cover-report || status=1; \
	  echo "make coverage took $$(( SECONDS - start )) s"; \
	  exit $$status

cover-run:
	rm -rf $(COV_OBJ)/data && mkdir -p $(COV_OBJ)/data
	$(MAKE) --no-print-directory COVER=1 OBJ=$(COV_OBJ) -j$(JOBS) sim-all
	COVER=1 OBJ=$(COV_OBJ) TEST_JOBS=$(JOBS) bash dv/run_tests.sh $(COV_TESTS)

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# The hierarchy and page keys are dropped before the merge, so the instances
# of a module in every build and unit testbench count as one unit. $(1) is the
# folder, $(2) the data files, and the merge is written to $(1)/units.dat.
define cov_units
	verilator_coverage --write $(1)/all.dat $(2)
	sed -e "s/\x01page\x02[^\x01']*//" -e "s/\x01h\x02[^\x01']*//" $(1)/all.dat > $(1)/flat.dat
	verilator_coverage --write $(1)/units.dat $(1)/flat.dat
endef

# Line and branch points of data file $(2) as lcov records in folder $(1)
define cov_info
	verilator_coverage --filter-type line --write-info $(1)/line.raw.info $(2)
	verilator_coverage --filter-type branch --write-info $(1)/branch.raw.info $(2)
endef

cover-report:
	@missing=0; for test in $(COV_TESTS); do \
	  test -s $(COV_OBJ)/data/$$test.dat || { echo "error: no coverage data from $$test"; missing=1; }; \
	done; exit $$missing
	$(call cov_units,$(COV_OBJ),$(wildcard $(COV_OBJ)/data/*.dat))
	awk -f dv/cover/exclude.awk $(COV_EXCLUDE) $(COV_OBJ)/units.dat > $(COV_OBJ)/kept.dat
	$(call cov_info,$(COV_OBJ),$(COV_OBJ)/kept.dat)
	$(COV_LCOV) --add-tracefile $(COV_OBJ)/line.raw.info -o $(COV_OBJ)/line.info
	$(COV_LCOV) --add-tracefile $(COV_OBJ)/branch.raw.info -o $(COV_OBJ)/branch.info
	rm -rf $(COV_OBJ)/annotate
	verilator_coverage --filter-type user --annotate-all --annotate-min 1 --annotate $(COV_OBJ)/annotate \
	  $(COV_OBJ)/units.dat > $(COV_OBJ)/user.txt
	@awk -v target=$(COV_TARGET) -v units="$(COV_UNITS)" -f dv/cover/table.awk \
	  $(COV_MISSES) $(COV_OBJ)/line.info $(COV_OBJ)/branch.info \
	  $(COV_OBJ)/annotate/qld_cover_*.sv

# -----------------------------------------------------------------------------
# qld_admit testbench alone
# -----------------------------------------------------------------------------
# unit-sched also builds the qld_sched testbench, which takes about half an
# hour under coverage, so this target builds and runs the qld_admit testbench
# alone. Its figures are not a merge with the other tests.
ADMIT_COV    := $(COV_OBJ)/admit
ADMIT_BIN    := $(COV_OBJ)/unit/sched/Vtb_admit

cover-admit:
	rm -rf $(ADMIT_COV) && mkdir -p $(ADMIT_COV)
	$(MAKE) --no-print-directory COVER=1 OBJ=$(COV_OBJ) $(ADMIT_BIN)
	$(ADMIT_BIN) +verilator+rand+reset+2 +verilator+quiet +verilator+coverage+file+$(ADMIT_COV)/unit-admit.dat \
	  > $(ADMIT_COV)/run.log 2>&1 || { cat $(ADMIT_COV)/run.log; exit 1; }
	grep '^admit: ' $(ADMIT_COV)/run.log
	$(call cov_units,$(ADMIT_COV),$(ADMIT_COV)/unit-admit.dat)
	$(call cov_info,$(ADMIT_COV),$(ADMIT_COV)/units.dat)
	$(COV_LCOV) --extract $(ADMIT_COV)/line.raw.info '*/qld_admit.sv' -o $(ADMIT_COV)/line.info
	$(COV_LCOV) --extract $(ADMIT_COV)/branch.raw.info '*/qld_admit.sv' -o $(ADMIT_COV)/branch.info
	verilator_coverage --annotate-points --annotate-min 1 --annotate $(ADMIT_COV)/annotate $(ADMIT_COV)/units.dat \
	  > /dev/null
	lcov --summary $(ADMIT_COV)/line.info 2>&1 | grep -E 'lines\.+: [0-9]'
	lcov --rc branch_coverage=1 --summary $(ADMIT_COV)/branch.info 2>&1 | grep -E 'branches\.+: [0-9]'

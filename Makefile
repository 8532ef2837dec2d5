# =============================================================================
# Makefile : lint, elaboration, model and tests
# =============================================================================

SHELL       := /bin/bash
OBJ         ?= obj
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= 4
CXX         ?= g++
CXXFLAGS    ?= -O2 -std=c++17 -Wall -Wextra
RTL_F       := rtl/qld.f
RTL_SRC     := $(shell grep -v '^+' $(RTL_F))

UNIT_TESTS  :=
TOP_TESTS   :=

.PHONY: all lint elab test model sim clean

all: model sim

include dv/builds.mk
include dv/formal/formal.mk
include model/model.mk
include dv/tb/tb.mk
include syn/synth.mk
include dv/unit/unit.mk
include $(sort $(wildcard dv/unit/*/unit.mk))
include dv/mutants/mutants.mk
include dv/cover/cover.mk

clean:
	rm -rf $(OBJ) build model/qld_ref

# -----------------------------------------------------------------------------
# Lint: Verilator and slang on every build
# -----------------------------------------------------------------------------
LINT_TARGETS := $(addprefix lint-,$(BUILDS))

lint: $(LINT_TARGETS)

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/qld_lint.vlt -f $(RTL_F) --top-module qld_top $(call build_gflags,$*)
	$(SLANG) -q -f $(RTL_F) --top qld_top $(call build_gflags,$*)

# -----------------------------------------------------------------------------
# Elaboration: Yosys finds no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
ELAB_BUILDS  ?= layout z64
ELAB_TARGETS := $(addprefix elab-,$(ELAB_BUILDS))
MACRO_LIBS    = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib)

elab: $(ELAB_TARGETS)

elab-%:
	@test -n "$(MACRO_LIBS)" || { echo "error: ASAP7 fakeram libraries not found under FLOW_HOME" >&2; exit 1; }
	@mkdir -p $(OBJ)/elab
	sed -e 's/@GFLAGS@/$(call build_gflags,$*)/' \
	    -e 's#@MACRO_LIBS@#$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib)\n)#' \
	    syn/elab.ys > $(OBJ)/elab/$*.ys
	TMPDIR=/tmp $(YOSYS) -q -l $(OBJ)/elab/$*.log -s $(OBJ)/elab/$*.ys

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# The harness builds are made in parallel first, then the tests run JOBS at a
# time. The tests that took longest in earlier runs start first, so that no core
# waits on one long test at the end.
TEST_LONG   := unit-sched unit-vnu unit-perm unit-cnu top-random top-team unit-model unit-intake top-soft \
               unit-llrmap top-z128-random top-share-team-flat top-share-team top-share-class-change \
               top-share-binary-open
TEST_ORDER   = $(filter $(UNIT_TESTS) $(TOP_TESTS),$(TEST_LONG)) \
               $(filter-out $(TEST_LONG),$(UNIT_TESTS) $(TOP_TESTS))

test:
	$(MAKE) --no-print-directory -j$(JOBS) sim-all
	TEST_JOBS=$(JOBS) bash dv/run_tests.sh $(TEST_ORDER)

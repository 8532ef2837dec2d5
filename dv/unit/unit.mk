# =============================================================================
# unit.mk : build and run recipes of the unit testbenches
# =============================================================================

# A unit build reads only part of the shared package, and its field named queue
# is linted with the top level
UNIT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYMRSVDWORD
UNIT_VFLAGS  := --timing --timescale 1ns/1ps --assert -Wall $(UNIT_WAIVERS) --x-assign unique --x-initial unique \
                -Irtl

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# $(1) top module, $(2) object folder, $(3) options, $(4) control and source
# files, $(5) executable relative to the object folder (V$(1) if empty)
define unit_verilate
	@mkdir -p $(2)
	$(VERILATOR) $(COVER_VFLAGS) $(UNIT_VFLAGS) $(3) --top-module $(1) --Mdir $(2) \
	  -o $(or $(5),V$(1)) -j $(JOBS) $(4)
endef

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
# $(1) name in the summary line, $(2) executable, $(3) log. The summary line is
# printed last, after any simulator messages, and a run without one fails.
define unit_run
	@$(2) +verilator+rand+reset+2 +verilator+quiet $(call cover_file,unit-$(1)) > $(3) 2>&1; \
	  status=$$?; grep -v '^$(1): [0-9]' $(3); \
	  grep '^$(1): [0-9]' $(3) || { echo '$(1): 0 passed, 1 failed (no summary line)'; status=1; }; \
	  exit $$status
endef

# =============================================================================
# config.mk : OpenROAD flow configuration for qld_top on ASAP7
# =============================================================================

QLD_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
QLD_BUILD  ?= default
QLD_UNIT   ?= qld_top

# The flow expands every variable it can see, so the build table is read
# with sed rather than included with its helper functions.
QLD_PARAMS := $(shell sed -n 's/^BUILD_$(QLD_BUILD) *:= *//p' $(QLD_ROOT)/dv/builds.mk)

ifneq ($(words $(QLD_PARAMS)),5)
  $(error unknown build '$(QLD_BUILD)' in dv/builds.mk)
endif

# The layout builds put their sign and hard-decision RAMs into macros, as at
# full size, where every context RAM is over the 4,096-bit limit.
QLD_FLOP_BITS_layout       := 1024
QLD_FLOP_BITS_layout_rows4 := 1024
QLD_FLOP_BITS              := $(or $(QLD_FLOP_BITS_$(QLD_BUILD)),4096)

# A unit is laid out alone under its own name. slang ignores a parameter that
# the unit does not have, so every unit gets the whole list, which includes
# the widths that qld_top gives qld_perm (INV_W, FWD_W).
ifeq ($(QLD_UNIT),qld_top)
  QLD_VARIANT := $(QLD_BUILD)
else
  QLD_VARIANT := $(QLD_BUILD)-$(patsubst qld_%,%,$(QLD_UNIT))
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = $(QLD_UNIT)
export DESIGN_NICKNAME      = qld
export FLOW_VARIANT         = $(QLD_VARIANT)

export VERILOG_FILES       := $(addprefix $(QLD_ROOT)/,$(shell grep -v '^+' $(QLD_ROOT)/rtl/qld.f))
export VERILOG_INCLUDE_DIRS = $(QLD_ROOT)/rtl
export VERILOG_TOP_PARAMS   = Z          $(word 1,$(QLD_PARAMS)) \
                              NUM_CTX    $(word 2,$(QLD_PARAMS)) \
                              MSG_W      $(word 3,$(QLD_PARAMS)) \
                              NUM_QUEUES $(word 4,$(QLD_PARAMS)) \
                              MAX_ROWS   $(word 5,$(QLD_PARAMS)) \
                              FLOP_BITS  $(QLD_FLOP_BITS) \
                              INV_W      $(word 3,$(QLD_PARAMS)) \
                              FWD_W      $(shell echo $$(($(word 3,$(QLD_PARAMS)) + 1)))
export SDC_FILE             = $(QLD_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# The stock adder map places HAxp5 half adders, which the platform lists as
# don't-use, so the adders are left to abc.
export ADDER_MAP_FILE       =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------
# Every shape that qld_ram_sp can pick. The fakeram models have one timing
# view, used at both corners, and no layout, so their GDS cells stay empty.
QLD_MACROS                  = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
                              fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                              fakeram7_64x21 fakeram7_64x25 fakeram7_64x28

export ADDITIONAL_LEFS      = $(foreach macro,$(QLD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(QLD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.55
export MACRO_PLACE_HALO     = 2 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to +30 ps on global-route parasitics, because detailed route
# moved the macro input paths of qld_seq by up to 15 ps at BC, and a repair to
# zero then left them failing.
export HOLD_SLACK_MARGIN    = 30

# =============================================================================
# builds.mk : parameter sets built and tested in CI
# =============================================================================

# name               Z    NUM_CTX  MSG_W  NUM_QUEUES  MAX_ROWS
BUILD_default      := 256 4        5      16          20
BUILD_z128         := 128 8        6      16          20
BUILD_z64          := 64  2        4      4           20
BUILD_z64c3        := 64  3        5      7           20
BUILD_z64c4        := 64  4        5      16          20
BUILD_layout       := 16  2        5      4           8
BUILD_layout_rows4 := 16  2        5      4           4

# layout_rows4 is the build of the qld_cnu layout, because qld_cnu at
# MAX_ROWS 8 needs more memory to route than the layout machine has. One
# top-level test runs at it.
BUILDS             := default z128 z64 z64c3 z64c4 layout layout_rows4

build_word          = $(word $(2),$(BUILD_$(1)))
build_gflags        = -GZ=$(call build_word,$(1),1) -GNUM_CTX=$(call build_word,$(1),2) \
                      -GMSG_W=$(call build_word,$(1),3) -GNUM_QUEUES=$(call build_word,$(1),4) \
                      -GMAX_ROWS=$(call build_word,$(1),5)

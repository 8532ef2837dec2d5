# =============================================================================
# elab.ys : whole-design elaboration checks
# =============================================================================

# RAM macros as black boxes
@MACRO_LIBS@

read_slang -f rtl/qld.f --top qld_top @GFLAGS@
hierarchy -check -top qld_top
proc
opt_clean

# No latch may be inferred
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

# Loops, undriven and multiply driven nets
check -assert

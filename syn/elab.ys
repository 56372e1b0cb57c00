# =============================================================================
# elab.ys
# Whole-design elaboration and structural checks
# =============================================================================

read_slang --top kun_dcls_top -f rtl/kun_dcls.f
hierarchy -check -top kun_dcls_top
proc

# The clock-gate wrapper holds the only intended latch.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr m:kun_clock_gate %d

flatten
opt_clean
check -assert

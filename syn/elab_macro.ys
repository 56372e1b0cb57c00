# =============================================================================
# elab_macro.ys
# Macro-build elaboration and structural checks
# =============================================================================

read_slang --top kun_dcls_top --unroll-limit=1000000 -D KUN_SRAM_MACRO -f rtl/kun_dcls.f -f rtl/lib/kun_macro_models.f
hierarchy -check -top kun_dcls_top
proc

# The macro build adds a clock gate for each check-bit word of the undo RAMs,
# 16 RAMs of 96 words, beside the checking gate. Every latch must still be
# the latched enable of a gate.
select -assert-count 1537 w:*enable_latched %ci1:+$dlatch[Q] t:$dlatch %i
select -assert-none t:$*latch* t:$sr %u w:*enable_latched %ci1:+$dlatch[Q] t:$dlatch %i %d

opt_clean
check -assert

# =============================================================================
# elab_checks.ys
# Structural checks after the design is read
# =============================================================================

hierarchy -check -top kun_dcls_top
proc

# The clock-gate wrapper holds the only intended latch, the one that drives
# its latched enable. The front end flattens the design, so the latch is
# found by the net it drives.
select -assert-count 1 w:*enable_latched %ci1:+$dlatch[Q] t:$dlatch %i
select -assert-none t:$*latch* t:$sr %u w:*enable_latched %ci1:+$dlatch[Q] t:$dlatch %i %d

opt_clean
check -assert

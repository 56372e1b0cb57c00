# =============================================================================
# elab.ys
# Whole-design elaboration and structural checks
# =============================================================================

read_slang --top kun_dcls_top --unroll-limit=1000000 -f rtl/kun_dcls.f
script syn/elab_checks.ys

# ============================================================================
# synth_reset.sdc
# Reset exception for synthesis only
# ============================================================================

# The reset reaches its pins without a buffer tree until layout builds one,
# so synthesis neither times nor builds for recovery and removal. Layout
# reads constraints.sdc alone and times them in full.
set_false_path -to [all_registers -async_pins]

# =============================================================================
# reset_timing.tcl : Restore reset recovery checks after placement
# =============================================================================

# Placement has buffered the reset tree by now, so the recovery and removal
# checks on asynchronous pins go back in before clock tree synthesis.
unset_path_exceptions -to [all_registers -async_pins]

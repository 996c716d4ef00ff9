# =============================================================================
# grt_allow_congestion.tcl : Keep global route overflow for the detailed router
# =============================================================================

# Each global_route call sets the congestion switch from its own flags, and the
# incremental routes of the flow's global route step pass none, so the switch
# is added to every call that ends an incremental route.
if {[info commands opw_global_route] eq ""} {
  rename global_route opw_global_route
  proc global_route {args} {
    if {"-end_incremental" in $args && "-allow_congestion" ni $args} {
      lappend args -allow_congestion
    }
    opw_global_route {*}$args
  }
}

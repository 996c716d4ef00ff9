# =============================================================================
# dedupe.tcl : Maps repeated module copies onto one module
# =============================================================================

# The slang front end writes one module per instance, so the 16 bank slices
# and every other repeated unit would be mapped once per copy. Identical copies
# are pointed at one module here and the rest are dropped.

set dump $::env(OBJECTS_DIR)/opw_elaborated.rtlil
write_rtlil $dump

set pairs [exec $::env(PYTHON_EXE) [file join [file dirname [info script]] dedupe.py] $dump]
file delete $dump

set map_args {}
foreach line [split $pairs "\n"] {
  lassign [split [string trim $line] " "] old new
  if {$old ne ""} {
    lappend map_args -map $old $new
  }
}
puts "dedupe: [expr {[llength $map_args] / 3}] module copies mapped onto their first copy"

if {[llength $map_args] > 0} {
  chtype {*}$map_args
  hierarchy -top $::env(DESIGN_NAME)
}

# Keep every module through the flatten of the coarse passes
setattr -mod -set keep_hierarchy 1 *

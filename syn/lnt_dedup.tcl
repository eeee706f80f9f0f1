# ============================================================================
# lnt_dedup.tcl : merge modules elaborated once per instance
# ============================================================================

# read_slang names every instance body after its path (lnt_white_lane$...
# gen_lane[3].u_lane), so sixteen equal lanes arrive as sixteen modules.
# Equal bodies are mapped onto one module, leaves first, so that hierarchical
# synthesis works on each body once.

set lnt_scratch $::env(OBJECTS_DIR)/lnt_dedup.rtlil
set lnt_finder [file join [file dirname [info script]] lnt_dedup.py]
set lnt_merged 0

while { 1 } {
  write_rtlil $lnt_scratch
  set renames [exec python3 $lnt_finder $lnt_scratch]
  if { [llength $renames] == 0 } {
    break
  }
  foreach {duplicate keeper} $renames {
    chtype -map $duplicate $keeper
  }
  hierarchy -top $::env(DESIGN_NAME)
  incr lnt_merged [expr { [llength $renames] / 2 }]
}

file delete $lnt_scratch
puts "Merged $lnt_merged duplicate module bodies"

# Read by the flow after its final report, with parasitics loaded.
set signoff [open $::env(REPORTS_DIR)/slx_signoff.rpt w]
puts $signoff "design $::env(DESIGN_NAME)"
puts $signoff "routed [design_is_routed]"
puts $signoff "instances [llength [get_cells *]]"

# SLACK PER CORNER
foreach corner {WC BC} {
  foreach {check path} {setup max hold min} {
    set slack [worst_slack -corner $corner -$path]
    puts $signoff "$check $corner worst slack [format %.1f $slack]"
  }
}
close $signoff

# Read by the flow after its final report, with parasitics loaded.
set signoff_file $::env(REPORTS_DIR)/slx_signoff.rpt
set signoff [open $signoff_file w]
puts $signoff "design $::env(DESIGN_NAME)"
puts $signoff "routed [design_is_routed]"
puts $signoff "instances [llength [get_cells *]]"
close $signoff

# SLACK PER CORNER
foreach corner {WC BC} {
  foreach {check path} {setup max hold min} {
    set signoff [open $signoff_file a]
    puts -nonewline $signoff "$check $corner "
    close $signoff
    report_worst_slack -$path -corner $corner -digits 1 >> $signoff_file
  }
}

# Static timing of the synthesized design, run with openroad

# Clocks are ideal and nets carry no wire load, so the figures are logic delay only. Resets
# are not buffered before placement, so we time data pins and leave recovery and removal out.

set corner  $::env(PDC_STA_CORNER)
set out_dir $::env(PDC_STA_OUT)
set paths   [expr {[info exists ::env(PDC_STA_PATHS)] ? $::env(PDC_STA_PATHS) : 20}]

foreach lib $::env(PDC_STA_LIBS) {
  read_liberty $lib
}
read_db $::env(PDC_STA_ODB)
read_sdc $::env(PDC_STA_SDC)
sta::set_recovery_removal_checks_enabled 0

# Cells on a path, without the launching flop. A top-level port has no slash in its name.
proc path_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if {[string first / $name] >= 0 && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  set start [get_full_name [get_property $path_end startpoint]]
  if {[string first / $start] >= 0} {
    incr levels -1
  }
  return $levels
}

proc endpoint_table {file_name delay count slack_max} {
  set path_ends [find_timing_paths -path_delay $delay -group_path_count $count \
                   -endpoint_path_count 1 -slack_max $slack_max -sort_by_slack]
  set file [open $file_name w]
  puts $file "slack_ps\tlevels\tarrival_ps\tstartpoint\tendpoint"
  foreach path_end $path_ends {
    puts $file [format "%.1f\t%d\t%.1f\t%s\t%s" \
                  [get_property $path_end slack] \
                  [path_levels $path_end] \
                  [get_property $path_end data_arrival_time] \
                  [get_full_name [get_property $path_end startpoint]] \
                  [get_full_name [get_property $path_end endpoint]]]
  }
  close $file
  return [llength $path_ends]
}

# The setup corner reports max paths and the hold corner min paths.
set delay [expr {$corner eq "BC" ? "min" : "max"}]

set summary [open $out_dir/$corner.summary w]
puts $summary "corner $corner, $delay paths"
puts $summary "worst_slack_ps [format %.1f [expr {[sta::worst_slack_cmd $delay] * 1e12}]]"
puts $summary "total_negative_slack_ps [format %.1f [expr {[sta::total_negative_slack_cmd $delay] * 1e12}]]"
puts $summary "failing_endpoints [endpoint_table $out_dir/$corner.failing.tsv $delay 1000000 0]"
puts $summary "registers [llength [all_registers -cells]]"
close $summary

endpoint_table $out_dir/$corner.worst.tsv $delay $paths 1e30
report_checks -path_delay $delay -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out_dir/$corner.paths.rpt
report_design_area >> $out_dir/$corner.summary
report_cell_usage > $out_dir/$corner.cells.rpt

# Static timing of the synthesized netlist before placement, run with openroad

# Clocks are ideal and nets carry no wire load, so the figures are logic delay only. Recovery
# and removal are searched apart from setup and hold, both at this corner. The reset nets are
# not buffered before placement, so a reset driven from a flop shows its whole fanout on one
# pin and its figures are pessimistic until the layout has buffered it.

set corner  $::env(PDC_STA_CORNER)
set out_dir $::env(PDC_STA_OUT)
set paths   [expr {[info exists ::env(PDC_STA_PATHS)] ? $::env(PDC_STA_PATHS) : 20}]

foreach lib $::env(PDC_STA_LIBS) {
  read_liberty $lib
}
read_db $::env(PDC_STA_ODB)
read_sdc $::env(PDC_STA_SDC)
sta::set_recovery_removal_checks_enabled 0

# The setup corner reports max paths and the hold corner min paths.
set delay [expr {$corner eq "BC" ? "min" : "max"}]

# Cells on a path, without the launching flop. A top-level port has no slash in its name.
proc path_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[string first / [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {[string first / [get_full_name [get_property $path_end startpoint]]] >= 0} {
    incr levels -1
  }
  return $levels
}

proc path_arrival {path_end} {
  return [get_property [lindex [get_property $path_end points] end] arrival]
}

# Unit of an endpoint, the chain of u_ instances above the register. Flattened hierarchy is
# joined with dots and kept hierarchy with slashes. Generate scopes such as g_channel[0] are
# left out so both copies of a unit fall into one row.
proc endpoint_unit {pin_name} {
  set slash [string last / $pin_name]
  if {$slash < 0} {
    return "(ports)"
  }
  set chain {}
  foreach part [lrange [split [string range $pin_name 0 [expr {$slash - 1}]] ./] 0 end-1] {
    if {[string match u_* $part]} {
      lappend chain $part
    }
  }
  return [expr {[llength $chain] > 0 ? [join $chain .] : "(top)"}]
}

proc path_row {path_end} {
  return [format "%.1f\t%d\t%.1f\t%s\t%s" \
            [get_property $path_end slack] \
            [path_levels $path_end] \
            [path_arrival $path_end] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]]]
}

# One path per endpoint, worst first
set path_ends [find_timing_paths -path_delay $delay -group_path_count 100000000 \
                 -endpoint_path_count 1 -sort_by_slack]

# Worst paths and every failing endpoint
set header "slack_ps\tlevels\tarrival_ps\tstartpoint\tendpoint"
set worst_file   [open $out_dir/$corner.worst.tsv w]
set failing_file [open $out_dir/$corner.failing.tsv w]
puts $worst_file   $header
puts $failing_file $header
set failing 0
set index 0
foreach path_end $path_ends {
  set slack [get_property $path_end slack]
  if {$index < $paths || $slack < 0} {
    set row [path_row $path_end]
    if {$index < $paths} {
      puts $worst_file $row
    }
    if {$slack < 0} {
      puts $failing_file $row
      incr failing
    }
  }
  incr index
}
close $worst_file
close $failing_file

# Worst path per unit
array set unit_count {}
array set unit_failing {}
array set unit_worst {}
foreach path_end $path_ends {
  set unit [endpoint_unit [get_full_name [get_property $path_end endpoint]]]
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_failing($unit) 0
    set unit_worst($unit) $path_end
  }
  incr unit_count($unit)
  if {[get_property $path_end slack] < 0} {
    incr unit_failing($unit)
  }
}
set unit_file [open $out_dir/$corner.units.tsv w]
puts $unit_file "unit\tendpoints\tfailing\t$header"
foreach unit [lsort [array names unit_count]] {
  puts $unit_file "$unit\t$unit_count($unit)\t$unit_failing($unit)\t[path_row $unit_worst($unit)]"
}
close $unit_file

# Path ends do not survive the next search, so keep what the summary needs.
set endpoint_count [llength $path_ends]
set worst_slack [expr {$endpoint_count > 0 ? [get_property [lindex $path_ends 0] slack] : ""}]
set path_ends {}

# Worst register-to-register paths, free of the port budgets of a unit timed alone
set internal_ends {}
if {[llength [all_registers -cells]] > 0} {
  set internal_ends [find_timing_paths -path_delay $delay \
                       -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                       -group_path_count $paths -endpoint_path_count 1 -sort_by_slack]
}
set internal_file [open $out_dir/$corner.internal.tsv w]
puts $internal_file $header
foreach path_end $internal_ends {
  puts $internal_file [path_row $path_end]
}
close $internal_file
set internal_slack none
if {[llength $internal_ends] > 0} {
  set internal_slack [get_property [lindex $internal_ends 0] slack]
}
set internal_ends {}

# Recovery and removal, one path per reset pin. The worst paths of each check and every
# failing one go to reset.tsv.
sta::set_recovery_removal_checks_enabled 1
set reset_pins [all_registers -async_pins]
set reset_file [open $out_dir/$corner.reset.tsv w]
puts $reset_file "check\t$header"
array set reset_figures {}
foreach {check reset_delay} {recovery max removal min} {
  set reset_ends {}
  if {[llength $reset_pins] > 0} {
    set reset_ends [find_timing_paths -path_delay $reset_delay -to $reset_pins \
                      -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
  }
  set reset_failing 0
  set index 0
  foreach path_end $reset_ends {
    set slack [get_property $path_end slack]
    if {$slack < 0} {
      incr reset_failing
    }
    if {$index < $paths || $slack < 0} {
      puts $reset_file "$check\t[path_row $path_end]"
    }
    incr index
  }
  set reset_figures($check,endpoints) [llength $reset_ends]
  set reset_figures($check,failing) $reset_failing
  if {[llength $reset_ends] > 0} {
    set reset_figures($check,slack) [format "%.1f" [get_property [lindex $reset_ends 0] slack]]
  } else {
    set reset_figures($check,slack) none
  }
  set reset_ends {}
}
close $reset_file
sta::set_recovery_removal_checks_enabled 0

# Paths between clk and pclk, which carry the max delay of the constraints instead of a clock
# relation. Where both clocks have ports there must be some, or the bound did not apply. Path
# ends do not survive the next search, so each direction is summed up before the next.
set crossing_count 0
set crossing_slack none
if {[llength [get_ports -quiet pclk]] > 0 && [llength [get_ports -quiet clk]] > 0} {
  foreach {launch capture} {pclk clk clk pclk} {
    set crossing_ends [find_timing_paths -path_delay max -from [get_clocks $launch] \
                         -to [get_clocks $capture] -group_path_count 100000000 \
                         -endpoint_path_count 1 -sort_by_slack]
    if {[llength $crossing_ends] > 0} {
      set slack [get_property [lindex $crossing_ends 0] slack]
      if {$crossing_slack eq "none" || $slack < $crossing_slack} {
        set crossing_slack $slack
      }
    }
    incr crossing_count [llength $crossing_ends]
    set crossing_ends {}
  }
  if {$crossing_count == 0} {
    error "no timed path between clk and pclk"
  }
  sta::redirect_file_begin $out_dir/$corner.crossing.rpt
  foreach {launch capture} {pclk clk clk pclk} {
    report_checks -path_delay max -from [get_clocks $launch] -to [get_clocks $capture] \
      -group_path_count 3 -endpoint_path_count 1 -digits 1
  }
  sta::redirect_file_end
}

set reset_ports 0
foreach reset {rst_n presetn} {
  incr reset_ports [llength [get_ports -quiet $reset]]
}

# Summary, one key and value a line
set summary [open $out_dir/$corner.summary w]
puts $summary "corner\t$corner"
puts $summary "delay\t$delay"
puts $summary "endpoints\t$endpoint_count"
if {$endpoint_count > 0} {
  puts $summary [format "worst_slack_ps\t%.1f" $worst_slack]
} else {
  puts $summary "worst_slack_ps\tnone"
}
if {$internal_slack ne "none"} {
  puts $summary [format "internal_slack_ps\t%.1f" $internal_slack]
} else {
  puts $summary "internal_slack_ps\tnone"
}
puts $summary [format "total_negative_slack_ps\t%.1f" \
                 [expr {[sta::total_negative_slack_cmd $delay] * 1e12}]]
puts $summary "failing_endpoints\t$failing"
puts $summary "crossing_endpoints\t$crossing_count"
if {$crossing_slack eq "none"} {
  puts $summary "crossing_slack_ps\tnone"
} else {
  puts $summary [format "crossing_slack_ps\t%.1f" $crossing_slack]
}
puts $summary "reset_ports\t$reset_ports"
foreach check {recovery removal} {
  puts $summary "${check}_endpoints\t$reset_figures($check,endpoints)"
  puts $summary "${check}_slack_ps\t$reset_figures($check,slack)"
  puts $summary "${check}_failing\t$reset_figures($check,failing)"
}
puts $summary "cells\t[llength [get_cells *]]"
puts $summary "registers\t[llength [all_registers -cells]]"
puts $summary [format "area_um2\t%.1f" [expr {[rsz::design_area] * 1e12}]]
close $summary

report_checks -path_delay $delay -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out_dir/$corner.paths.rpt
sta::redirect_file_begin $out_dir/$corner.cells.rpt
report_cell_usage
sta::redirect_file_end

# Figures of a routed unit, run with the flow's openroad after make finish

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_dir $::env(PDC_PNR_OUT)
set spef    $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# Cells and area. Fill, tap and end cells are counted apart from the logic.
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE
                                     ENDCAP_POST}} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# Routing. A signal or clock net with two or more pins needs a wire.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET SCAN}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}

# Ports, for the check of their delays against 6_final.sdc
set ports_file [open $out_dir/ports.tsv w]
puts $ports_file "port\tdirection"
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  puts $ports_file "[$bterm getName]\t[string tolower [$bterm getIoType]]"
}
close $ports_file

# Cells on a path, without the launching flop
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

set summary [open $out_dir/pnr.summary w]
set paths_file [open $out_dir/paths.tsv w]
puts $paths_file "corner\tcheck\tslack_ps\tlevels\tstartpoint\tendpoint"
puts $summary "design\t$::env(DESIGN_NAME)"
puts $summary "cells\t$cells"
puts $summary "macros\t$macros"
puts $summary "physical_cells\t$physical"
puts $summary [format "cell_area_um2\t%.1f" $cell_area]
puts $summary [format "macro_area_um2\t%.1f" $macro_area]
puts $summary [format "core_area_um2\t%.1f" $core_area]
puts $summary [format "utilization_pct\t%.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $summary "signal_nets\t$signal_nets"
puts $summary "routed_nets\t$routed_nets"

# Setup, hold, recovery and removal at both corners, one path per endpoint. The worst 10 of
# each and every failing one go to paths.tsv. The reset checks are searched on their own, so
# that the setup and hold figures stay those of the data pins. A unit without a reset port
# has no reset pin to time.
set reset_pins [all_registers -async_pins]
set has_reset_port [expr {[llength [get_ports -quiet rst_n]] + [llength [get_ports -quiet presetn]] > 0}]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min recovery max removal min} {
    set reset_check [expr {$check in {recovery removal}}]
    sta::set_recovery_removal_checks_enabled $reset_check
    set path_ends {}
    if {!$reset_check} {
      set path_ends [find_timing_paths -corner $corner -path_delay $delay \
                       -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
    } elseif {[llength $reset_pins] > 0} {
      set path_ends [find_timing_paths -corner $corner -path_delay $delay -to $reset_pins \
                       -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
    }
    set endpoints [llength $path_ends]
    set tns 0.0
    set failing 0
    set index 0
    foreach path_end $path_ends {
      set slack [get_property $path_end slack]
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr failing
      }
      if {$index < 10 || $slack < 0} {
        puts $paths_file [format "%s\t%s\t%.1f\t%d\t%s\t%s" $corner $check $slack \
                            [path_levels $path_end] \
                            [get_full_name [get_property $path_end startpoint]] \
                            [get_full_name [get_property $path_end endpoint]]]
      }
      incr index
    }
    if {$endpoints == 0 && (!$reset_check || $has_reset_port)} {
      error "no timed endpoint for $check at $corner"
    }
    set wns [expr {$endpoints > 0 ? [get_property [lindex $path_ends 0] slack] : 0.0}]
    puts $summary "${check}_endpoints_$corner\t$endpoints"
    puts $summary [format "${check}_wns_ps_$corner\t%.1f" $wns]
    puts $summary [format "${check}_tns_ps_$corner\t%.1f" $tns]
    puts $summary "${check}_failing_$corner\t$failing"
    set path_ends {}
  }
}
close $paths_file
close $summary

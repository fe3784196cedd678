# Timing constraints of pdc_top on ASAP7, times in ps

set clk_period  2133
set pclk_period 10000

# A unit without a clk port (pdc_addr_map, for example) is timed port to port against a
# virtual clock of the same period.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # The clocks are asynchronous and the only crossing is pdc_apb_cdc. Its payload is sampled
  # directly in the other clock and must settle before the request or acknowledge has passed
  # the two pdc_sync_2ff flops, so every path between the clocks is bounded by one clk period
  # and only hold is cut. We give no asynchronous clock group, because OpenSTA drops every
  # register path of such a group before it looks at a max delay on it. OpenSTA has no
  # -datapath_only either, and -ignore_clock_latency is its equivalent.
  foreach {launch capture} {pclk clk clk pclk} {
    set_max_delay -ignore_clock_latency $clk_period \
      -from [get_clocks $launch] -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# APB ports belong to pclk, every other port to clk
proc pdc_port_group {ports apb} {
  set group {}
  foreach port $ports {
    set name [get_property $port name]
    if {$name eq "clk" || $name eq "pclk"} {
      continue
    }
    set is_apb [regexp {^(presetn|psel|penable|pwrite|paddr|pwdata|prdata|pready|pslverr)} $name]
    if {$is_apb == $apb} {
      lappend group $port
    }
  }
  return $group
}

# Port delays are measured from the clock pin of one register of the unit, the first by name.
# Once the clock tree is built, a port path then starts or ends at the latency of that tree,
# as it does between two units of pdc_top, where the neighbour is a register on the same tree.
# Measured from the clock port instead, a unit laid out alone sees its inputs arrive a whole
# insertion delay (about 150 ps at BC) ahead of its own registers and macros, and hold repair
# would pad every input for a path that does not exist in the chip. Before the tree is built
# the clocks are ideal and the reference pin changes nothing.
proc pdc_reference_pin {clock} {
  set pins {}
  if {[llength [get_ports -quiet $clock]] > 0} {
    foreach pin [all_registers -clock $clock -clock_pins] {
      lappend pins [get_full_name $pin]
    }
  }
  return [lindex [lsort $pins] 0]
}

# Inputs that the neighbouring unit drives straight from its registers, with no cell between
# (the write data of pdc_admit into the write-buffer macros). Their earliest arrival is that
# register's clock-to-output, so they get a minimum delay of 0. The 5 % would hide, on the
# unit alone, the macro hold miss that pdc_top has.
set pdc_registered_inputs {adm_wb_we adm_wb_idx adm_wb_data adm_wb_strb}

# port delays, 30 % of the period at most and 5 % at least
foreach {clock period apb} [list clk $clk_period 0 pclk $pclk_period 1] {
  set inputs  [pdc_port_group [all_inputs] $apb]
  set outputs [pdc_port_group [all_outputs] $apb]
  set reference {}
  set reference_pin [pdc_reference_pin $clock]
  if {$reference_pin ne ""} {
    set reference [list -reference_pin [get_pins $reference_pin]]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {0.30 * $period}] -clock $clock {*}$reference $inputs
    set_input_delay -min [expr {0.05 * $period}] -clock $clock {*}$reference $inputs
    foreach port $inputs {
      regsub {\[[0-9]+\]$} [get_property $port name] {} bus
      if {$bus in $pdc_registered_inputs} {
        set_input_delay -min 0 -clock $clock {*}$reference $port
      }
    }
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {0.30 * $period}] -clock $clock {*}$reference $outputs
    set_output_delay -min [expr {0.00 * $period}] -clock $clock {*}$reference $outputs
  }
}

# The reset pins of the pdc_rst_sync flops are asserted asynchronously and released in their
# own clock, so they are the only reset pins left untimed. Every other reset pin is checked for
# recovery and removal. A reset port of a unit alone stands for the synchronized reset of
# pdc_top and has the port delays of its clock like any other input.
proc pdc_sync_reset_pins {} {
  set pins {}
  foreach pin [all_registers -async_pins] {
    if {[regexp {(^|[./])u_[a-z_]*rst_sync[./]} [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}
set pdc_sync_resets [pdc_sync_reset_pins]
if {[llength $pdc_sync_resets] > 0} {
  set_false_path -to $pdc_sync_resets
}

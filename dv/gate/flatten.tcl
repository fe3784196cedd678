# Netlist for Verilator, every standard cell replaced by the function of its Liberty view

yosys -import

foreach lib $::env(PDC_GATE_LIBS) {
  read_liberty -ignore_miss_func -setattr pdc_liberty_cell $lib
}
read_verilog -lib $::env(PDC_GATE_MACRO)
read_verilog $::env(PDC_GATE_NETLIST)
hierarchy -top $::env(PDC_GATE_TOP)

# Tap, fill and decap cells of a routed netlist have no function and no signal pin.
foreach pattern {TAPCELL* FILLER* DECAP*} {
  delete [list t:$pattern]
}

# Only the cells are flattened. The modules of a hierarchical netlist stay, so that the two
# channels are built once by Verilator and not twice.
setattr -mod -set keep_hierarchy 1 A:pdc_liberty_cell %n
flatten
hierarchy -top $::env(PDC_GATE_TOP)
opt_clean -purge
stat

# A unit netlist is renamed, so that it sits behind a wrapper with the RTL name.
if {$::env(PDC_GATE_RENAME) ne ""} {
  yosys rename $::env(PDC_GATE_TOP) $::env(PDC_GATE_RENAME)
}
write_verilog -noattr $::env(PDC_GATE_OUT)

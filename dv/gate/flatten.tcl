# Flat netlist for Verilator, with every standard cell replaced by the function in its Liberty
# view and the register-file macros left as instances of their simulation model

yosys -import

foreach lib $::env(PDC_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -lib $::env(PDC_GATE_MACRO)
read_verilog $::env(PDC_GATE_NETLIST)
hierarchy -top $::env(PDC_GATE_TOP)

# Tap, fill and decap cells of a routed netlist have no function and no signal pin.
foreach pattern {TAPCELL* FILLER* DECAP*} {
  delete [list t:$pattern]
}
flatten
opt_clean
stat

# A unit netlist is renamed, so that it sits behind a wrapper with the RTL name.
if {$::env(PDC_GATE_RENAME) ne ""} {
  yosys rename $::env(PDC_GATE_TOP) $::env(PDC_GATE_RENAME)
}
write_verilog -noattr $::env(PDC_GATE_OUT)

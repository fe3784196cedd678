# Flat netlist for Verilator, with every standard cell replaced by the function in its Liberty
# view and the register-file macros left as instances of their simulation model

yosys -import

foreach lib $::env(PDC_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -lib $::env(PDC_GATE_MACRO)
read_verilog $::env(PDC_GATE_NETLIST)
hierarchy -top $::env(PDC_GATE_TOP)
flatten
opt_clean
stat
write_verilog -noattr $::env(PDC_GATE_OUT)

[tasks]
slots
reach
props prove
track prove
burst prove
slot prove
link prove
fill prove
skid prove
cur prove
out prove

[options]
slots: mode bmc
slots: depth 11
reach: mode cover
reach: depth 16
prove: mode prove
prove: depth 1

[engines]
slots: abc bmc3
reach: smtbmc yices
prove: smtbmc bitwuzla

[script]
--pycode-begin--
parts = ["props", "track", "burst", "slot", "link", "fill", "skid", "cur", "out"]
check = f"-G CHECK={1 << parts.index(task)} -G INDUCTION=1 " if task in parts else ""
output(f"read_slang -D FORMAL -I . {check}pdc_ram_1r1w_model.v pdc_ram_1r1w.v "
       "pdc_rd_return.v pdc_rd_return_fv_chk.sv pdc_rd_return_fv.sv --top pdc_rd_return_fv")
--pycode-end--
prep -top pdc_rd_return_fv
flatten
memory_map
opt -full
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/pdc_widths.vh
../rtl/include/pdc_params.vh
../rtl/pdc_ram_1r1w_model.v
../rtl/pdc_ram_1r1w.v
../rtl/pdc_rd_return.v
../rtl/chk/pdc_rd_return_fv_chk.sv
pdc_rd_return_fv.sv

[tasks]
slots
reach

[options]
slots: mode bmc
reach: mode cover
slots: depth 11
reach: depth 16

[engines]
slots: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . pdc_ram_1r1w_model.v pdc_ram_1r1w.v pdc_rd_return.v pdc_rd_return_fv_chk.sv pdc_rd_return_fv.sv --top pdc_rd_return_fv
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

[tasks]
small prove
sp0 prove
sp1 prove
sp2 prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 12

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
small: read_slang -D FORMAL -I . -G FIELD_MAX=7 -G HOLD_W=5 -G AGE_W=4 pdc_bank_timing.v pdc_bank_timing_chk.sv pdc_bank_timing_fv.sv --top pdc_bank_timing_fv
sp0: read_slang -D FORMAL -I . -G TIMING_SET=0 -G HOLD_W=10 -G AGE_W=8 pdc_bank_timing.v pdc_bank_timing_chk.sv pdc_bank_timing_fv.sv --top pdc_bank_timing_fv
sp1: read_slang -D FORMAL -I . -G TIMING_SET=1 -G HOLD_W=9 -G AGE_W=7 pdc_bank_timing.v pdc_bank_timing_chk.sv pdc_bank_timing_fv.sv --top pdc_bank_timing_fv
sp2: read_slang -D FORMAL -I . -G TIMING_SET=2 -G HOLD_W=8 -G AGE_W=6 pdc_bank_timing.v pdc_bank_timing_chk.sv pdc_bank_timing_fv.sv --top pdc_bank_timing_fv
reach: read_slang -D FORMAL -D COVER -I . pdc_bank_timing.v pdc_bank_timing_chk.sv pdc_bank_timing_fv.sv --top pdc_bank_timing_fv
prep -top pdc_bank_timing_fv
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/pdc_widths.vh
../rtl/include/pdc_params.vh
../rtl/include/pdc_regmap.vh
../rtl/include/pdc_dfi.vh
../rtl/include/pdc_sched_kinds.vh
../rtl/pdc_bank_timing.v
../rtl/chk/pdc_bank_timing_chk.sv
pdc_bank_timing_fv.sv

[tasks]
order

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_queues_fv_chk.sv pdc_queues_fv.sv --top pdc_queues_fv
prep -top pdc_queues_fv
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../rtl/include/pdc_widths.vh
../rtl/include/pdc_params.vh
../rtl/include/pdc_regmap.vh
../rtl/pdc_adm_hold.v
../rtl/pdc_age_matrix.v
../rtl/pdc_open_rows.v
../rtl/pdc_admit.v
../rtl/pdc_rd_queue.v
../rtl/pdc_wr_queue.v
../rtl/chk/pdc_queues_fv_chk.sv
pdc_fv_queues.svh
pdc_queues_fv.sv

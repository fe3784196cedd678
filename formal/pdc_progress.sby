[tasks]
promote
reach

[options]
promote: mode prove
promote: depth 2
reach: mode cover
reach: depth 8

[engines]
promote: smtbmc bitwuzla
reach: smtbmc yices

[script]
promote: read_slang -D FORMAL -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_progress_fv.sv --top pdc_progress_fv
reach: read_slang -D FORMAL -D COVER -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_progress_fv.sv --top pdc_progress_fv
prep -top pdc_progress_fv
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
pdc_fv_queues.svh
pdc_progress_fv.sv

[tasks]
lead
cap full
count
cap_pdr full
cap_smt full
cap_glucose full
# two read and two write entries, so Q = 4 in the LEAD rule
count_small
cap_small
reach_small

[options]
lead: mode bmc
lead: depth 64
cap: mode bmc
cap: depth 184
count: mode prove
count: depth 6
cap_pdr: mode prove
cap_glucose: mode bmc
cap_glucose: depth 184
cap_smt: mode bmc
cap_smt: depth 184
cap_smt: skip 181
count_small: mode prove
count_small: depth 6
cap_small: mode bmc
cap_small: depth 105
reach_small: mode cover
reach_small: depth 105

[engines]
lead: abc dc2; scorr; dc2; bmc3 -c
cap: abc dc2; scorr; dc2; bmc3 -c -S 181
count: smtbmc bitwuzla
cap_pdr: abc dc2; scorr; dc2; pdr
cap_glucose: abc dc2; scorr; dc2; bmc3 -g -S 181
cap_smt: smtbmc yices
count_small: smtbmc bitwuzla
cap_small: abc dc2; scorr; dc2; bmc3 -c -S 101
reach_small: smtbmc yices

[script]
lead: read_slang -D FORMAL -D PROGRESS_LEAD -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv --top pdc_sched_fv
count: read_slang -D FORMAL -D PROGRESS_COUNT -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv -G PORTS=1 -G ADDR_W=3 --top pdc_sched_fv
full: read_slang -D FORMAL -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv -G PORTS=1 -G ADDR_W=3 --top pdc_sched_fv
count_small: read_slang -D FORMAL -D PROGRESS_COUNT -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv -G PORTS=1 -G ADDR_W=3 -G RDQ_DEPTH=2 -G WRQ_DEPTH=2 -G AGE_LEAD=92 -G AGE_CAP=97 --top pdc_sched_fv
cap_small: read_slang -D FORMAL -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv -G PORTS=1 -G ADDR_W=3 -G RDQ_DEPTH=2 -G WRQ_DEPTH=2 -G AGE_LEAD=92 -G AGE_CAP=97 --top pdc_sched_fv
reach_small: read_slang -D FORMAL -D PROGRESS_REACH -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_sched_fv_chk.sv pdc_sched_fv.sv -G PORTS=1 -G ADDR_W=3 -G RDQ_DEPTH=2 -G WRQ_DEPTH=2 -G AGE_LEAD=92 -G AGE_CAP=97 -G REACH_WAIT=96 --top pdc_sched_fv
prep -top pdc_sched_fv
flatten
techmap t:$shiftx
opt -fast
setundef -anyseq
# Start from the state after the reset cycle, so that scorr sees the reset values. Registers
# without a reset keep an open value. The sim pass reports the reset assumption as failed.
chformal -lower
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[files]
../rtl/include/pdc_widths.vh
../rtl/include/pdc_params.vh
../rtl/include/pdc_regmap.vh
../rtl/include/pdc_dfi.vh
../rtl/include/pdc_sched_kinds.vh
../rtl/pdc_adm_hold.v
../rtl/pdc_age_matrix.v
../rtl/pdc_open_rows.v
../rtl/pdc_admit.v
../rtl/pdc_rd_queue.v
../rtl/pdc_wr_queue.v
../rtl/pdc_sched_summary.v
../rtl/pdc_sched_mode.v
../rtl/pdc_sched_page.v
../rtl/pdc_sched_grant.v
../rtl/pdc_sched_phase.v
../rtl/pdc_sched_pick.v
../rtl/pdc_sched_issue.v
../rtl/pdc_bank_timing.v
../rtl/pdc_refresh.v
../rtl/pdc_sched.v
../rtl/chk/pdc_sched_fv_chk.sv
pdc_fv_queues.svh
pdc_sched_fv.sv

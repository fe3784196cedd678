[tasks]
hit
hit_pdr
hit_bmc
col
turn
bmc
turn_bmc

[options]
hit: mode prove
hit: depth 20
hit_bmc: mode bmc
hit_pdr: mode prove
hit_bmc: depth 40
col: mode prove
col: depth 4
turn: mode prove
turn: depth 4
bmc: mode bmc
bmc: depth 48
turn_bmc: mode bmc
turn_bmc: depth 40

[engines]
hit: smtbmc bitwuzla
hit_bmc: abc bmc3
hit_pdr: abc pdr
col: abc pdr
turn: abc pdr
bmc: abc bmc3
turn_bmc: abc bmc3

[script]
col: read_slang -D FORMAL -G COL_BOUND=40 -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
bmc: read_slang -D FORMAL -G COL_BOUND=24 -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
turn: read_slang -D FORMAL -D PROGRESS_TURN -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
hit: read_slang -D FORMAL -D PROGRESS_HIT -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
hit_pdr: read_slang -D FORMAL -D PROGRESS_HIT -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
hit_bmc: read_slang -D FORMAL -D PROGRESS_HIT -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
turn_bmc: read_slang -D FORMAL -G TURN_BOUND=16 -D PROGRESS_TURN -I . pdc_adm_hold.v pdc_age_matrix.v pdc_open_rows.v pdc_admit.v pdc_rd_queue.v pdc_wr_queue.v pdc_sched_summary.v pdc_sched_mode.v pdc_sched_page.v pdc_sched_grant.v pdc_sched_phase.v pdc_sched_pick.v pdc_sched_issue.v pdc_bank_timing.v pdc_refresh.v pdc_sched.v pdc_bank_timing_chk.sv pdc_sched_progress_chk.sv pdc_sched_progress_fv.sv --top pdc_sched_progress_fv
prep -top pdc_sched_progress_fv
# The engine's readiness and the refresh requests become free inputs. The engine's bank, power
# and WCK state stay, and the wrapper constrains the rest.
cutpoint w:u_sched.bt_*_ph0 w:u_sched.bt_*_ph1 w:u_sched.bt_*_cnd w:u_sched.bt_*_cnd_ph0 w:u_sched.bt_*_rdy w:u_sched.bt_*_rdy_ph0 w:u_sched.bt_banks_idle
cutpoint w:u_sched.ref_pb_want w:u_sched.ref_ab_want w:u_sched.ref_bank w:u_sched.ref_pair w:u_sched.ref_urgent w:u_sched.ref_positive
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
../rtl/chk/pdc_bank_timing_chk.sv
../rtl/chk/pdc_sched_progress_chk.sv
pdc_fv_queues.svh
pdc_sched_progress_fv.sv

rtl/pdc_ram_1r1w_model.v
rtl/pdc_ram_1r1w.v
rtl/pdc_sync_2ff.v
rtl/pdc_rst_sync.v
rtl/pdc_adm_hold.v
rtl/pdc_age_matrix.v
rtl/pdc_open_rows.v
rtl/pdc_admit.v
rtl/pdc_rd_queue.v
rtl/pdc_wr_queue.v
rtl/pdc_sched_pick.v
rtl/pdc_sched_issue.v
rtl/pdc_sched_phase.v
rtl/pdc_bank_timing.v
rtl/pdc_refresh.v
rtl/pdc_sched_summary.v
rtl/pdc_sched_mode.v
rtl/pdc_sched_page.v
rtl/pdc_sched_grant.v
rtl/pdc_sched.v
rtl/pdc_power.v
rtl/pdc_sat_count.v
rtl/pdc_chan_arb.v
rtl/pdc_wr_buf.v
rtl/pdc_dfi_if.v
rtl/pdc_channel.v

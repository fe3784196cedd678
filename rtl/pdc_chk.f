rtl/chk/pdc_ram_1r1w_chk.sv
rtl/chk/pdc_wr_buf_chk.sv
rtl/chk/pdc_dfi_if_chk.sv
rtl/chk/pdc_power_chk.sv
rtl/chk/pdc_chan_arb_chk.sv
rtl/chk/pdc_apb_cdc_chk.sv
rtl/chk/pdc_regs_chk.sv
rtl/chk/pdc_maint_chk.sv
rtl/chk/pdc_freq_chg_chk.sv
rtl/chk/pdc_top_chk.sv
rtl/chk/pdc_qos_chk.sv
rtl/chk/pdc_admit_chk.sv
rtl/chk/pdc_rd_queue_chk.sv
rtl/chk/pdc_wr_queue_chk.sv
rtl/chk/pdc_queue_link_chk.sv
rtl/chk/pdc_bank_timing_chk.sv
rtl/chk/pdc_refresh_chk.sv
rtl/chk/pdc_sched_chk.sv
rtl/chk/pdc_port_rd_chk.sv
rtl/chk/pdc_port_wr_chk.sv
rtl/chk/pdc_rd_return_chk.sv
rtl/chk/pdc_queues_fv_chk.sv
rtl/chk/pdc_rd_return_fv_chk.sv
rtl/chk/pdc_sched_fv_chk.sv

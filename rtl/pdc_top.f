rtl/pdc_ram_1r1w_model.v
rtl/pdc_ram_1r1w.v
rtl/pdc_sync_2ff.v
rtl/pdc_rst_sync.v

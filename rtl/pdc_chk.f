rtl/chk/pdc_ram_1r1w_chk.sv

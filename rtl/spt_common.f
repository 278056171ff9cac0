rtl/spt_pkg.sv
rtl/spt_ram_1r1w.sv
rtl/spt_rst_sync.sv
rtl/spt_rst_copy.sv
rtl/spt_rr_pick.sv

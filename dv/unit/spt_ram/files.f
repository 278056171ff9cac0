rtl/spt_ram_sp.sv
rtl/spt_ram_1r1w.sv

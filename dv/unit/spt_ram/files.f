rtl/spt_ram_1r1w.sv

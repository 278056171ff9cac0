[options]
splitnets on

[gold]
read_slang --top spt_rts spt_pkg.sv spt_tse_pkg.sv spt_ram_1r1w.sv spt_rts.sv
prep -top spt_rts
memory_map
opt_clean

[gate]
read_slang --top spt_rts spt_pkg.sv spt_tse_pkg.sv spt_ram_1r1w.sv spt_rts_gate.sv
prep -top spt_rts
memory_map
opt_clean

[strategy sat]
use sat
depth 2

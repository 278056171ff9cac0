[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top spt_egress_rob_fv spt_pkg.sv spt_egress_rob.sv spt_egress_rob_fv.sv
prep -top spt_egress_rob_fv

[files]
../rtl/spt_pkg.sv
../rtl/spt_egress_rob.sv
spt_egress_rob_fv.sv

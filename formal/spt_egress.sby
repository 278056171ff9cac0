[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 16
timeout 1800

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top spt_egress_fv spt_pkg.sv spt_ram_1r1w.sv spt_rr_pick.sv spt_egress_pkg.sv spt_egress_arb.sv spt_egress_rob.sv spt_egress_out.sv spt_egress.sv spt_egress_fv.sv
prep -top spt_egress_fv

[files]
../rtl/spt_pkg.sv
../rtl/spt_ram_1r1w.sv
../rtl/spt_rr_pick.sv
../rtl/spt_egress_pkg.sv
../rtl/spt_egress_arb.sv
../rtl/spt_egress_rob.sv
../rtl/spt_egress_out.sv
../rtl/spt_egress.sv
spt_egress_fv.sv

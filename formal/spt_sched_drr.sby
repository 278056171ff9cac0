[tasks]
bmc
prove
prove_heavy
cover

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
prove_heavy: mode prove
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
prove: abc pdr
prove_heavy: abc pdr
cover: smtbmc yices

[script]
~prove_heavy: read_slang -D FORMAL --top spt_sched_drr_fv spt_pkg.sv spt_sched_drr.sv spt_sched_drr_fv.sv
prove_heavy: read_slang -D FORMAL -G WeightA=3 -G WeightB=1 -G Quantum=5 --top spt_sched_drr_fv spt_pkg.sv spt_sched_drr.sv spt_sched_drr_fv.sv
prep -top spt_sched_drr_fv

[files]
../rtl/spt_pkg.sv
../rtl/spt_sched_drr.sv
spt_sched_drr_fv.sv

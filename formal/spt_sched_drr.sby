[tasks]
prove
prove_heavy
cover

[options]
prove: mode prove
prove: depth 4
prove_heavy: mode prove
prove_heavy: depth 4
cover: mode cover
cover: depth 16
timeout 1800

[engines]
prove: smtbmc yices
prove_heavy: smtbmc yices
cover: smtbmc yices

[script]
~prove_heavy: read_slang -D FORMAL --top spt_sched_drr_fv spt_pkg.sv spt_rr_pick.sv spt_sched_drr.sv spt_sched_drr_fv.sv
prove_heavy: read_slang -D FORMAL -G WeightA=3 -G WeightB=1 -G Quantum=5 --top spt_sched_drr_fv spt_pkg.sv spt_rr_pick.sv spt_sched_drr.sv spt_sched_drr_fv.sv
prep -top spt_sched_drr_fv

[files]
../rtl/spt_pkg.sv
../rtl/spt_rr_pick.sv
../rtl/spt_sched_drr.sv
spt_sched_drr_fv.sv

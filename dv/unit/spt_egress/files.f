-f rtl/spt_common.f
rtl/spt_egress_pkg.sv
rtl/spt_egress_arb.sv
rtl/spt_egress_rob.sv
rtl/spt_egress_out.sv
rtl/spt_egress.sv
dv/checkers/spt_egress_arb_checker.sv
dv/checkers/spt_egress_rob_checker.sv
dv/checkers/spt_egress_out_checker.sv
dv/checkers/spt_egress_checker.sv

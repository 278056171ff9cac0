-f rtl/spt_common.f
rtl/spt_qrd_pkg.sv
rtl/spt_lvlconst.sv
rtl/spt_qrd_sqrt.sv
rtl/spt_qrd_lanes.sv
rtl/spt_qrd_pivot.sv
rtl/spt_qrd_seq.sv
rtl/spt_qrd_load.sv
rtl/spt_qrd_arb.sv
rtl/spt_qrd_out.sv
rtl/spt_qrd.sv
dv/unit/spt_qrd/spt_qrd_ref.cpp
dv/checkers/spt_lvlconst_checker.sv
dv/checkers/spt_qrd_sqrt_checker.sv
dv/checkers/spt_qrd_arb_checker.sv
dv/checkers/spt_qrd_seq_checker.sv
dv/checkers/spt_qrd_load_checker.sv
dv/checkers/spt_qrd_checker.sv
dv/model/spt_model.cpp
dv/model/spt_model_dpi.cpp

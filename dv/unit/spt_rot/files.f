-f rtl/spt_common.f
rtl/spt_rot_arb.sv
rtl/spt_rot_mac.sv
rtl/spt_rot_qbuf.sv
rtl/spt_rot.sv
dv/checkers/spt_rot_checker.sv
dv/checkers/spt_rot_apri_checker.sv
dv/model/spt_model.cpp
dv/model/spt_model_dpi.cpp

-f rtl/spt_common.f
rtl/spt_rot_mac.sv
dv/unit/spt_rot_mac/spt_rot_mac_ref.cpp
dv/unit/spt_rot_mac/tb_spt_rot_mac_run.sv

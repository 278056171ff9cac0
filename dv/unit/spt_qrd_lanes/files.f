-f rtl/spt_common.f
rtl/spt_qrd_pkg.sv
rtl/spt_qrd_lanes.sv
dv/unit/spt_qrd_lanes/spt_qrd_lanes_ref.cpp
dv/unit/spt_qrd_lanes/tb_spt_qrd_lanes_run.sv

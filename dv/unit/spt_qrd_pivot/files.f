-f rtl/spt_common.f
rtl/spt_qrd_pkg.sv
rtl/spt_qrd_pivot.sv
dv/unit/spt_qrd_pivot/spt_qrd_pivot_ref.cpp
dv/unit/spt_qrd_pivot/tb_spt_qrd_pivot_run.sv

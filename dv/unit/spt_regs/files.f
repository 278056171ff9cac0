-f rtl/spt_common.f
rtl/spt_csr_tenant.sv
rtl/spt_csr.sv
dv/checkers/spt_csr_checker.sv
dv/checkers/spt_csr_tenant_checker.sv
dv/unit/spt_regs/spt_regs_table.cpp

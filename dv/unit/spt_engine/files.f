rtl/spt_pkg.sv
rtl/spt_ram_1r1w.sv
rtl/spt_rr_pick.sv
rtl/spt_rst_copy.sv
rtl/spt_tse_pkg.sv
rtl/spt_tse_order.sv
rtl/spt_tse_load.sv
rtl/spt_tse_pd_add.sv
rtl/spt_tse_pd_terms.sv
rtl/spt_tse_pd_child.sv
rtl/spt_tse_pd.sv
rtl/spt_tse_list.sv
rtl/spt_tse_apri.sv
rtl/spt_tse_ctx.sv
rtl/spt_tse.sv
rtl/spt_rts_seq.sv
rtl/spt_rts_lambda.sv
rtl/spt_rts_row.sv
rtl/spt_rts_apri.sv
rtl/spt_rts.sv
rtl/spt_llr.sv
rtl/spt_engine.sv
dv/checkers/spt_tse_checker.sv
dv/checkers/spt_tse_load_checker.sv
dv/checkers/spt_tse_pd_checker.sv
dv/checkers/spt_tse_list_checker.sv
dv/checkers/spt_rts_lambda_checker.sv
dv/checkers/spt_rts_apri_checker.sv
dv/checkers/spt_rts_checker.sv
dv/checkers/spt_llr_checker.sv
dv/model/spt_model.cpp
dv/unit/spt_engine/tb_spt_engine.cpp

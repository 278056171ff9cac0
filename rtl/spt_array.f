-f rtl/spt_common.f
rtl/spt_ingress_pkg.sv
rtl/spt_qrd_pkg.sv
rtl/spt_tse_pkg.sv
rtl/spt_egress_pkg.sv
rtl/spt_desc_recip.sv
rtl/spt_desc.sv
rtl/spt_csr_tenant.sv
rtl/spt_csr.sv
rtl/spt_lvlconst.sv
rtl/spt_ingress_track.sv
rtl/spt_ingress_jobs.sv
rtl/spt_ingress_input.sv
rtl/spt_ingress_room.sv
rtl/spt_ingress_ant_apri.sv
rtl/spt_ingress_ant_table.sv
rtl/spt_ingress_ant_stream.sv
rtl/spt_ingress_ant.sv
rtl/spt_ingress_chan.sv
rtl/spt_ingress_apri.sv
rtl/spt_ingress_fe.sv
rtl/spt_ingress_rec.sv
rtl/spt_ingress.sv
rtl/spt_qrd_sqrt.sv
rtl/spt_qrd_lanes.sv
rtl/spt_qrd_pivot.sv
rtl/spt_qrd_load.sv
rtl/spt_qrd_seq.sv
rtl/spt_qrd_out.sv
rtl/spt_qrd_arb.sv
rtl/spt_qrd.sv
rtl/spt_rot_arb.sv
rtl/spt_rot_mac.sv
rtl/spt_rot_qbuf.sv
rtl/spt_rot.sv
rtl/spt_rstore_load.sv
rtl/spt_rstore.sv
rtl/spt_sched_drr.sv
rtl/spt_sched_ctx.sv
rtl/spt_sched.sv
rtl/spt_tse_load.sv
rtl/spt_tse_order.sv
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
rtl/spt_egress_arb.sv
rtl/spt_egress_rob.sv
rtl/spt_egress_out.sv
rtl/spt_egress.sv
rtl/spt_backend.sv
rtl/spt_core.sv
rtl/spt_top_array.sv

module spt_backend
  import spt_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic     clk,
    input logic     rst_n,
    input logic     sync_rst_n,
    input spt_cfg_t cfg_i,

    input  logic                                        fe_sto_slot_wr_en_i,
    input  spt_tenant_t                                 fe_sto_slot_wr_tenant_i,
    input  logic           [    RSlotW-1:0]             fe_sto_slot_wr_slot_i,
    input  logic           [           3:0]             fe_sto_slot_wr_beat_i,
    input  logic           [ SlotDataW-1:0]             fe_sto_slot_wr_data_i,
    input  logic                                        fe_sto_slot_commit_i,
    input  spt_tenant_t                                 fe_sto_slot_commit_tenant_i,
    input  spt_slot_meta_t                              fe_sto_slot_commit_meta_i,
    output logic           [NumTenants-1:0]             sto_slot_avail_o,
    output logic           [NumTenants-1:0][RSlotW-1:0] sto_slot_next_o,
    input  logic                                        fe_sto_vec_valid_i,
    input  spt_tenant_t                                 fe_sto_vec_tenant_i,
    input  spt_vec_entry_t                              fe_sto_vec_entry_i,
    input  logic           [     ApriW-1:0]             fe_sto_vec_apri_i,
    output logic           [NumTenants-1:0]             sto_vec_pop_o,

    output logic [  LlrDataW-1:0] m_axis_llr_tdata_o,
    output logic [  LlrKeepW-1:0] m_axis_llr_tkeep_o,
    output logic [   TenantW-1:0] m_axis_llr_tdest_o,
    output logic [  OutUserW-1:0] m_axis_llr_tuser_o,
    output logic                  m_axis_llr_tlast_o,
    output logic                  m_axis_llr_tvalid_o,
    input  logic                  m_axis_llr_tready_i,
    input  logic [NumTenants-1:0] llr_tenant_ready_i,

    output logic                                        egr_desc_sent_valid_o,
    output spt_tenant_t                                 egr_desc_sent_tenant_o,
    output spt_tag_t                                    egr_desc_sent_tag_o,
    output logic        [NumTenants-1:0][          4:0] sch_csr_nodes_o,
    output logic        [NumTenants-1:0][CtxQuotaW-1:0] sch_csr_ctx_held_o,
    output logic        [NumTenants-1:0]                egr_csr_elem_out_o,
    output logic        [NumTenants-1:0]                egr_csr_exhausted_o,
    output logic        [NumTenants-1:0]                backend_csr_flush_done_o
);

  logic             [NumTenants-1:0]                 sto_sch_head_valid;
  spt_slot_meta_t   [NumTenants-1:0]                 sto_sch_head_meta;
  logic                                              sch_sto_issue_valid;
  spt_tenant_t                                       sch_sto_issue_tenant;
  logic             [   EngineW-1:0]                 sch_sto_issue_engine;
  logic             [  ContextW-1:0]                 sch_sto_issue_ctx;
  logic             [      RobW-1:0]                 sch_sto_issue_rob;
  logic                                              sto_sch_issue_ready;
  logic                                              sto_eng_load_valid;
  spt_load_beat_t                                    sto_eng_load;

  logic             [NumTenants-1:0]                 sch_eng_credit;
  logic                                              sto_sch_load_start_valid;
  logic             [NumEngines-1:0]                 eng_sch_node_valid;
  spt_tenant_t      [NumEngines-1:0]                 eng_sch_node_tenant;
  logic             [NumEngines-1:0]                 eng_sch_ctx_free_valid;
  logic             [NumEngines-1:0][  ContextW-1:0] eng_sch_ctx_free_ctx;
  logic             [NumEngines-1:0]                 eng_egr_res_valid;
  spt_result_beat_t [NumEngines-1:0]                 eng_egr_res;
  logic             [NumEngines-1:0]                 egr_eng_res_ready;
  logic             [NumEngines-1:0][NumTenants-1:0] eng_csr_flush_done;

  logic             [NumTenants-1:0]                 egr_sch_rob_free;
  logic             [NumTenants-1:0]                 sto_csr_flush_done;
  logic             [NumTenants-1:0]                 sch_csr_flush_done;
  logic             [NumTenants-1:0]                 egr_csr_flush_done;
  logic             [NumTenants-1:0]                 engines_flush_done;
  logic                                              rstore_rst_n;
  logic                                              sched_rst_n;
  logic                                              egress_rst_n;

  // reset copies
  spt_rst_copy u_rstore_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (rstore_rst_n)
  );

  spt_rst_copy u_sched_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (sched_rst_n)
  );

  spt_rst_copy u_egress_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (egress_rst_n)
  );

  // store
  spt_rstore u_rstore (
      .clk                        (clk),
      .rst_n                      (rstore_rst_n),
      .cfg_i                      (cfg_i),
      .fe_sto_slot_wr_en_i        (fe_sto_slot_wr_en_i),
      .fe_sto_slot_wr_tenant_i    (fe_sto_slot_wr_tenant_i),
      .fe_sto_slot_wr_slot_i      (fe_sto_slot_wr_slot_i),
      .fe_sto_slot_wr_beat_i      (fe_sto_slot_wr_beat_i),
      .fe_sto_slot_wr_data_i      (fe_sto_slot_wr_data_i),
      .fe_sto_slot_commit_i       (fe_sto_slot_commit_i),
      .fe_sto_slot_commit_tenant_i(fe_sto_slot_commit_tenant_i),
      .fe_sto_slot_commit_meta_i  (fe_sto_slot_commit_meta_i),
      .sto_slot_avail_o           (sto_slot_avail_o),
      .sto_slot_next_o            (sto_slot_next_o),
      .fe_sto_vec_valid_i         (fe_sto_vec_valid_i),
      .fe_sto_vec_tenant_i        (fe_sto_vec_tenant_i),
      .fe_sto_vec_entry_i         (fe_sto_vec_entry_i),
      .fe_sto_vec_apri_i          (fe_sto_vec_apri_i),
      .sto_vec_pop_o              (sto_vec_pop_o),
      .sto_sch_head_valid_o       (sto_sch_head_valid),
      .sto_sch_head_meta_o        (sto_sch_head_meta),
      .sch_sto_issue_valid_i      (sch_sto_issue_valid),
      .sch_sto_issue_tenant_i     (sch_sto_issue_tenant),
      .sch_sto_issue_engine_i     (sch_sto_issue_engine),
      .sch_sto_issue_ctx_i        (sch_sto_issue_ctx),
      .sch_sto_issue_rob_i        (sch_sto_issue_rob),
      .sto_sch_issue_ready_o      (sto_sch_issue_ready),
      .sto_eng_load_valid_o       (sto_eng_load_valid),
      .sto_eng_load_o             (sto_eng_load),
      .sto_csr_flush_done_o       (sto_csr_flush_done)
  );

  // scheduler, which also watches the header beats on the load bus
  assign sto_sch_load_start_valid = sto_eng_load_valid && sto_eng_load.beat == '0;

  spt_sched #(
      .EngineCount(EngineCount)
  ) u_sched (
      .clk                        (clk),
      .rst_n                      (sched_rst_n),
      .cfg_i                      (cfg_i),
      .sto_sch_head_valid_i       (sto_sch_head_valid),
      .sto_sch_head_meta_i        (sto_sch_head_meta),
      .sch_sto_issue_valid_o      (sch_sto_issue_valid),
      .sch_sto_issue_tenant_o     (sch_sto_issue_tenant),
      .sch_sto_issue_engine_o     (sch_sto_issue_engine),
      .sch_sto_issue_ctx_o        (sch_sto_issue_ctx),
      .sch_sto_issue_rob_o        (sch_sto_issue_rob),
      .sto_sch_issue_ready_i      (sto_sch_issue_ready),
      .eng_sch_node_valid_i       (eng_sch_node_valid),
      .eng_sch_node_tenant_i      (eng_sch_node_tenant),
      .eng_sch_ctx_free_valid_i   (eng_sch_ctx_free_valid),
      .eng_sch_ctx_free_ctx_i     (eng_sch_ctx_free_ctx),
      .egr_sch_rob_free_i         (egr_sch_rob_free),
      .sto_sch_load_start_valid_i (sto_sch_load_start_valid),
      .sto_sch_load_start_engine_i(sto_eng_load.engine),
      .sto_sch_load_start_ctx_i   (sto_eng_load.ctx),
      .sch_eng_credit_o           (sch_eng_credit),
      .sch_csr_nodes_o            (sch_csr_nodes_o),
      .sch_csr_ctx_held_o         (sch_csr_ctx_held_o),
      .sch_csr_flush_done_o       (sch_csr_flush_done)
  );

  // engine pool
  // the engine field is decoded here and passed on as zero, so all sixteen engines are one module
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    if (engine < EngineCount) begin : g_present
      logic           engine_load_valid;
      spt_load_beat_t engine_load;

      always_comb begin
        engine_load        = sto_eng_load;
        engine_load.engine = '0;
      end
      assign engine_load_valid = sto_eng_load_valid && sto_eng_load.engine == EngineW'(engine);

      spt_engine u_engine (
          .clk                     (clk),
          .rst_n                   (rst_n),
          .sync_rst_n              (sync_rst_n),
          .cfg_i                   (cfg_i),
          .sto_eng_load_valid_i    (engine_load_valid),
          .sto_eng_load_i          (engine_load),
          .sch_eng_credit_i        (sch_eng_credit),
          .eng_sch_node_valid_o    (eng_sch_node_valid[engine]),
          .eng_sch_node_tenant_o   (eng_sch_node_tenant[engine]),
          .eng_sch_ctx_free_valid_o(eng_sch_ctx_free_valid[engine]),
          .eng_sch_ctx_free_ctx_o  (eng_sch_ctx_free_ctx[engine]),
          .eng_egr_res_valid_o     (eng_egr_res_valid[engine]),
          .eng_egr_res_o           (eng_egr_res[engine]),
          .egr_eng_res_ready_i     (egr_eng_res_ready[engine]),
          .eng_csr_flush_done_o    (eng_csr_flush_done[engine])
      );
    end else begin : g_absent
      assign eng_sch_node_valid[engine]     = 1'b0;
      assign eng_sch_node_tenant[engine]    = '0;
      assign eng_sch_ctx_free_valid[engine] = 1'b0;
      assign eng_sch_ctx_free_ctx[engine]   = '0;
      assign eng_egr_res_valid[engine]      = 1'b0;
      assign eng_egr_res[engine]            = '0;
      assign eng_csr_flush_done[engine]     = '1;
    end
  end

  always_comb begin
    engines_flush_done = '1;
    for (int engine = 0; engine < NumEngines; engine++) begin
      engines_flush_done &= eng_csr_flush_done[engine];
    end
  end

  // egress
  spt_egress u_egress (
      .clk                   (clk),
      .rst_n                 (egress_rst_n),
      .cfg_i                 (cfg_i),
      .eng_egr_res_valid_i   (eng_egr_res_valid),
      .eng_egr_res_i         (eng_egr_res),
      .egr_eng_res_ready_o   (egr_eng_res_ready),
      .m_axis_llr_tdata_o    (m_axis_llr_tdata_o),
      .m_axis_llr_tkeep_o    (m_axis_llr_tkeep_o),
      .m_axis_llr_tdest_o    (m_axis_llr_tdest_o),
      .m_axis_llr_tuser_o    (m_axis_llr_tuser_o),
      .m_axis_llr_tlast_o    (m_axis_llr_tlast_o),
      .m_axis_llr_tvalid_o   (m_axis_llr_tvalid_o),
      .m_axis_llr_tready_i   (m_axis_llr_tready_i),
      .llr_tenant_ready_i    (llr_tenant_ready_i),
      .egr_sch_rob_free_o    (egr_sch_rob_free),
      .egr_desc_sent_valid_o (egr_desc_sent_valid_o),
      .egr_desc_sent_tenant_o(egr_desc_sent_tenant_o),
      .egr_desc_sent_tag_o   (egr_desc_sent_tag_o),
      .egr_csr_elem_out_o    (egr_csr_elem_out_o),
      .egr_csr_exhausted_o   (egr_csr_exhausted_o),
      .egr_csr_flush_done_o  (egr_csr_flush_done)
  );

  assign backend_csr_flush_done_o = sto_csr_flush_done & sch_csr_flush_done &
                                    egr_csr_flush_done & engines_flush_done;

endmodule

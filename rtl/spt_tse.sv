module spt_tse
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // the engine uses only the flush bits of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_cfg_t                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 sto_eng_load_valid_i,
    input  spt_load_beat_t                       sto_eng_load_i,
    input  logic           [NumTenants-1:0]      sch_eng_credit_i,
    output logic                                 eng_sch_node_valid_o,
    output spt_tenant_t                          eng_sch_node_tenant_o,
    output logic                                 eng_sch_ctx_free_valid_o,
    output logic           [  ContextW-1:0]      eng_sch_ctx_free_ctx_o,
    output logic           [NumTenants-1:0]      eng_csr_flush_done_o,
    output spt_ctx_phase_e                       tse_phase_o             [NumContexts],
    output logic                                 tse_kill_o              [NumContexts],
    output spt_load_hdr_t                        tse_hdr_o               [NumContexts],
    output logic           [ MaxLayers-1:0][1:0] tse_qam_o               [NumContexts],
    output logic                                 tse_exhausted_o         [NumContexts],
    output logic           [ListCountW-1:0]      tse_list_count_o        [NumContexts],
    output logic           [ListIndexW-1:0]      tse_ml_index_o          [NumContexts],
    output logic           [   MetricW-1:0]      tse_best_o              [NumContexts],
    output spt_apri_row_t                        tse_apri_o              [NumContexts],
    output logic           [   MetricW-1:0]      tse_list_radius_o       [NumContexts],
    input  logic                                 rts_tse_list_rd_en_i,
    input  logic           [  ContextW-1:0]      rts_tse_list_rd_ctx_i,
    input  logic           [ListIndexW-1:0]      rts_tse_list_rd_index_i,
    output logic           [     PathW-1:0]      tse_rts_list_rd_path_o,
    output logic           [   MetricW-1:0]      tse_rts_list_rd_metric_o,
    output logic                                 tse_rts_leaf_valid_o,
    output logic           [  ContextW-1:0]      tse_rts_leaf_ctx_o,
    output logic           [   MetricW-1:0]      tse_rts_leaf_metric_o,
    output logic           [     PathW-1:0]      tse_rts_leaf_path_o,
    input  logic                                 rts_tse_init_done_i,
    input  logic           [  ContextW-1:0]      rts_tse_init_ctx_i,
    input  logic                                 rts_tse_start_done_i,
    input  logic           [  ContextW-1:0]      rts_tse_start_ctx_i,
    input  logic                                 rts_tse_start_search_i,
    input  logic           [    LevelW-1:0]      rts_tse_start_depth_i,
    input  logic           [ PamPoints-1:0]      rts_tse_start_mask_i,
    input  logic           [   RadiusW-1:0]      rts_tse_start_radius_i,
    input  logic                                 llr_tse_done_i,
    input  logic           [  ContextW-1:0]      llr_tse_done_ctx_i
);

  // loader
  logic                             hdr_valid;
  logic            [  ContextW-1:0] hdr_ctx;
  spt_load_hdr_t                    hdr_beat;
  logic                             last_valid;
  logic            [  ContextW-1:0] last_ctx;
  logic                             copy_done;
  logic            [  ContextW-1:0] copy_ctx;
  logic                             row_wen;
  logic            [  RowAddrW-1:0] row_waddr;
  spt_tse_row_t                     row_even_wdata;
  spt_tse_row_t                     row_odd_wdata;
  logic                             apri_wen;
  logic            [  ContextW-1:0] apri_ctx;
  spt_apri_row_t                    apri_block;

  // issue
  logic                             issue_valid;
  logic            [  ContextW-1:0] issue_ctx;
  spt_tse_op_t                      issue_op;
  logic signed     [ SymValueW-1:0] issue_sym_re      [   RowSlots];
  logic signed     [ SymValueW-1:0] issue_sym_im      [   RowSlots];
  spt_tse_row_t                     row_even_rdata;
  spt_tse_row_t                     row_odd_rdata;
  logic            [   MetricW-1:0] pd_rdata;
  spt_apri_level_t                  apri_level;

  // writeback
  logic                             wb_valid;
  spt_tse_op_t                      wb_op;
  spt_tse_child_t                   wb_child;
  logic            [   MetricW-1:0] wb_dist;
  logic            [   MetricW-1:0] wb_metric;
  logic                             list_insert;
  logic            [     PathW-1:0] wb_path;

  // list
  logic                             list_radius_valid;
  logic            [  ContextW-1:0] list_radius_ctx;
  logic            [   RadiusW-1:0] list_radius;

  // fields of each context's header
  logic            [     ClipW-1:0] ctx_clip          [NumContexts];
  logic            [     NvarW-1:0] ctx_nvar          [NumContexts];
  logic            [ListCountW-1:0] list_size         [NumContexts];

  spt_tse_load u_load (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sto_eng_load_valid_i (sto_eng_load_valid_i),
      .sto_eng_load_i       (sto_eng_load_i),
      .load_tse_hdr_valid_o (hdr_valid),
      .load_tse_hdr_ctx_o   (hdr_ctx),
      .load_tse_hdr_o       (hdr_beat),
      .load_tse_last_valid_o(last_valid),
      .load_tse_last_ctx_o  (last_ctx),
      .load_tse_copy_done_o (copy_done),
      .load_tse_copy_ctx_o  (copy_ctx),
      .load_row_wen_o       (row_wen),
      .load_row_waddr_o     (row_waddr),
      .load_row_even_o      (row_even_wdata),
      .load_row_odd_o       (row_odd_wdata),
      .load_apri_wen_o      (apri_wen),
      .load_apri_ctx_o      (apri_ctx),
      .load_apri_o          (apri_block)
  );

  spt_tse_ctx u_ctx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_tenant_flush_i      (cfg_i.tenant_flush),
      .sch_eng_credit_i        (sch_eng_credit_i),
      .load_ctx_hdr_valid_i    (hdr_valid),
      .load_ctx_hdr_ctx_i      (hdr_ctx),
      .load_ctx_hdr_i          (hdr_beat),
      .load_ctx_last_valid_i   (last_valid),
      .load_ctx_last_ctx_i     (last_ctx),
      .load_ctx_copy_done_i    (copy_done),
      .load_ctx_copy_ctx_i     (copy_ctx),
      .load_row_wen_i          (row_wen),
      .load_row_waddr_i        (row_waddr),
      .load_row_even_i         (row_even_wdata),
      .load_row_odd_i          (row_odd_wdata),
      .ctx_pd_issue_valid_o    (issue_valid),
      .ctx_pd_issue_ctx_o      (issue_ctx),
      .ctx_pd_issue_op_o       (issue_op),
      .ctx_pd_issue_sym_re_o   (issue_sym_re),
      .ctx_pd_issue_sym_im_o   (issue_sym_im),
      .ctx_pd_row_even_o       (row_even_rdata),
      .ctx_pd_row_odd_o        (row_odd_rdata),
      .ctx_pd_dist_o           (pd_rdata),
      .pd_ctx_valid_i          (wb_valid),
      .pd_ctx_op_i             (wb_op),
      .pd_ctx_child_i          (wb_child),
      .pd_ctx_dist_i           (wb_dist),
      .pd_ctx_metric_i         (wb_metric),
      .ctx_list_insert_valid_o (list_insert),
      .ctx_list_insert_path_o  (wb_path),
      .list_ctx_radius_valid_i (list_radius_valid),
      .list_ctx_radius_ctx_i   (list_radius_ctx),
      .list_ctx_radius_i       (list_radius),
      .eng_sch_node_valid_o    (eng_sch_node_valid_o),
      .eng_sch_node_tenant_o   (eng_sch_node_tenant_o),
      .eng_sch_ctx_free_valid_o(eng_sch_ctx_free_valid_o),
      .eng_sch_ctx_free_ctx_o  (eng_sch_ctx_free_ctx_o),
      .eng_csr_flush_done_o    (eng_csr_flush_done_o),
      .tse_phase_o             (tse_phase_o),
      .tse_kill_o              (tse_kill_o),
      .tse_hdr_o               (tse_hdr_o),
      .tse_qam_o               (tse_qam_o),
      .tse_exhausted_o         (tse_exhausted_o),
      .tse_rts_leaf_valid_o    (tse_rts_leaf_valid_o),
      .tse_rts_leaf_ctx_o      (tse_rts_leaf_ctx_o),
      .tse_rts_leaf_metric_o   (tse_rts_leaf_metric_o),
      .tse_rts_leaf_path_o     (tse_rts_leaf_path_o),
      .rts_tse_init_done_i     (rts_tse_init_done_i),
      .rts_tse_init_ctx_i      (rts_tse_init_ctx_i),
      .rts_tse_start_done_i    (rts_tse_start_done_i),
      .rts_tse_start_ctx_i     (rts_tse_start_ctx_i),
      .rts_tse_start_search_i  (rts_tse_start_search_i),
      .rts_tse_start_depth_i   (rts_tse_start_depth_i),
      .rts_tse_start_mask_i    (rts_tse_start_mask_i),
      .rts_tse_start_radius_i  (rts_tse_start_radius_i),
      .llr_tse_done_i          (llr_tse_done_i),
      .llr_tse_done_ctx_i      (llr_tse_done_ctx_i)
  );

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_clip[c]  = tse_hdr_o[c].job.clip;
      ctx_nvar[c]  = tse_hdr_o[c].job.nvar;
      list_size[c] = tse_hdr_o[c].job.list;
    end
  end

  // a-priori bytes and list radius of each context
  spt_tse_apri u_apri (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_apri_wen_i(apri_wen),
      .load_apri_ctx_i(apri_ctx),
      .load_apri_i    (apri_block),
      .ctx_clip_i     (ctx_clip),
      .ctx_nvar_i     (ctx_nvar),
      .rd_en_i        (issue_valid),
      .rd_ctx_i       (issue_ctx),
      .rd_layer_i     (issue_op.layer),
      .rd_part_i      (issue_op.part),
      .rd_level_o     (apri_level),
      .apri_o         (tse_apri_o),
      .list_radius_o  (tse_list_radius_o)
  );

  spt_tse_pd u_pd (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid_i (issue_valid),
      .issue_op_i    (issue_op),
      .issue_sym_re_i(issue_sym_re),
      .issue_sym_im_i(issue_sym_im),
      .row_even_i    (row_even_rdata),
      .row_odd_i     (row_odd_rdata),
      .pd_i          (pd_rdata),
      .apri_i        (apri_level),
      .ctx_nvar_i    (ctx_nvar),
      .out_valid_o   (wb_valid),
      .out_op_o      (wb_op),
      .out_child_o   (wb_child),
      .out_dist_o    (wb_dist),
      .out_metric_o  (wb_metric)
  );

  spt_tse_list u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_valid_i  (copy_done),
      .clear_ctx_i    (copy_ctx),
      .insert_valid_i (list_insert),
      .insert_ctx_i   (wb_op.ctx),
      .insert_metric_i(wb_metric),
      .insert_path_i  (wb_path),
      .list_size_i    (list_size),
      .list_radius_i  (tse_list_radius_o),
      .radius_valid_o (list_radius_valid),
      .radius_ctx_o   (list_radius_ctx),
      .radius_o       (list_radius),
      .count_o        (tse_list_count_o),
      .ml_index_o     (tse_ml_index_o),
      .best_o         (tse_best_o),
      .rd_en_i        (rts_tse_list_rd_en_i),
      .rd_ctx_i       (rts_tse_list_rd_ctx_i),
      .rd_index_i     (rts_tse_list_rd_index_i),
      .rd_path_o      (tse_rts_list_rd_path_o),
      .rd_metric_o    (tse_rts_list_rd_metric_o)
  );

endmodule

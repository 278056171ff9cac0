module spt_engine
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              sync_rst_n,
    input  spt_cfg_t                          cfg_i,
    input  logic                              sto_eng_load_valid_i,
    input  spt_load_beat_t                    sto_eng_load_i,
    input  logic             [NumTenants-1:0] sch_eng_credit_i,
    output logic                              eng_sch_node_valid_o,
    output spt_tenant_t                       eng_sch_node_tenant_o,
    output logic                              eng_sch_ctx_free_valid_o,
    output logic             [  ContextW-1:0] eng_sch_ctx_free_ctx_o,
    output logic                              eng_egr_res_valid_o,
    output spt_result_beat_t                  eng_egr_res_o,
    input  logic                              egr_eng_res_ready_i,
    output logic             [NumTenants-1:0] eng_csr_flush_done_o
);

  spt_ctx_phase_e                          tse_phase      [NumContexts];
  logic                                    tse_kill       [NumContexts];
  spt_load_hdr_t                           tse_hdr        [NumContexts];
  logic            [   MaxLayers-1:0][1:0] tse_qam        [NumContexts];
  logic                                    tse_exhausted  [NumContexts];
  logic            [  ListCountW-1:0]      tse_list_count [NumContexts];
  logic            [  ListIndexW-1:0]      tse_ml_index   [NumContexts];
  logic            [     MetricW-1:0]      tse_best       [NumContexts];
  spt_apri_row_t                           tse_apri       [NumContexts];
  logic            [     MetricW-1:0]      tse_list_radius[NumContexts];

  logic                                    list_rd_en;
  logic            [    ContextW-1:0]      list_rd_ctx;
  logic            [  ListIndexW-1:0]      list_rd_index;
  logic            [       PathW-1:0]      list_rd_path;
  logic            [     MetricW-1:0]      list_rd_metric;

  logic                                    leaf_valid;
  logic            [    ContextW-1:0]      leaf_ctx;
  logic            [     MetricW-1:0]      leaf_metric;
  logic            [       PathW-1:0]      leaf_path;

  logic                                    init_done;
  logic            [    ContextW-1:0]      init_ctx;
  logic                                    start_done;
  logic            [    ContextW-1:0]      start_ctx;
  logic                                    start_search;
  logic            [      LevelW-1:0]      start_depth;
  logic            [   PamPoints-1:0]      start_mask;
  logic            [     RadiusW-1:0]      start_radius;

  logic                                    row_req;
  logic            [    ContextW-1:0]      row_ctx;
  logic                                    row_gnt;
  logic                                    row_valid;
  spt_lambda_row_t                         lambda_row;
  logic            [BitPositions-1:0]      ml_labels      [NumContexts];

  logic                                    llr_done;
  logic            [    ContextW-1:0]      llr_done_ctx;

  logic                                    tse_rst_n;
  logic                                    rts_rst_n;
  logic                                    llr_rst_n;

  // reset copies
  spt_rst_copy u_tse_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (tse_rst_n)
  );

  spt_rst_copy u_rts_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (rts_rst_n)
  );

  spt_rst_copy u_llr_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(sync_rst_n),
      .rst_n_o     (llr_rst_n)
  );

  spt_tse u_tse (
      .clk                     (clk),
      .rst_n                   (tse_rst_n),
      .cfg_i                   (cfg_i),
      .sto_eng_load_valid_i    (sto_eng_load_valid_i),
      .sto_eng_load_i          (sto_eng_load_i),
      .sch_eng_credit_i        (sch_eng_credit_i),
      .eng_sch_node_valid_o    (eng_sch_node_valid_o),
      .eng_sch_node_tenant_o   (eng_sch_node_tenant_o),
      .eng_sch_ctx_free_valid_o(eng_sch_ctx_free_valid_o),
      .eng_sch_ctx_free_ctx_o  (eng_sch_ctx_free_ctx_o),
      .eng_csr_flush_done_o    (eng_csr_flush_done_o),
      .tse_phase_o             (tse_phase),
      .tse_kill_o              (tse_kill),
      .tse_hdr_o               (tse_hdr),
      .tse_qam_o               (tse_qam),
      .tse_exhausted_o         (tse_exhausted),
      .tse_list_count_o        (tse_list_count),
      .tse_ml_index_o          (tse_ml_index),
      .tse_best_o              (tse_best),
      .tse_apri_o              (tse_apri),
      .tse_list_radius_o       (tse_list_radius),
      .rts_tse_list_rd_en_i    (list_rd_en),
      .rts_tse_list_rd_ctx_i   (list_rd_ctx),
      .rts_tse_list_rd_index_i (list_rd_index),
      .tse_rts_list_rd_path_o  (list_rd_path),
      .tse_rts_list_rd_metric_o(list_rd_metric),
      .tse_rts_leaf_valid_o    (leaf_valid),
      .tse_rts_leaf_ctx_o      (leaf_ctx),
      .tse_rts_leaf_metric_o   (leaf_metric),
      .tse_rts_leaf_path_o     (leaf_path),
      .rts_tse_init_done_i     (init_done),
      .rts_tse_init_ctx_i      (init_ctx),
      .rts_tse_start_done_i    (start_done),
      .rts_tse_start_ctx_i     (start_ctx),
      .rts_tse_start_search_i  (start_search),
      .rts_tse_start_depth_i   (start_depth),
      .rts_tse_start_mask_i    (start_mask),
      .rts_tse_start_radius_i  (start_radius),
      .llr_tse_done_i          (llr_done),
      .llr_tse_done_ctx_i      (llr_done_ctx)
  );

  spt_rts u_rts (
      .clk                     (clk),
      .rst_n                   (rts_rst_n),
      .tse_phase_i             (tse_phase),
      .tse_kill_i              (tse_kill),
      .tse_hdr_i               (tse_hdr),
      .tse_qam_i               (tse_qam),
      .tse_exhausted_i         (tse_exhausted),
      .tse_list_count_i        (tse_list_count),
      .tse_ml_index_i          (tse_ml_index),
      .tse_best_i              (tse_best),
      .tse_apri_i              (tse_apri),
      .rts_tse_list_rd_en_o    (list_rd_en),
      .rts_tse_list_rd_ctx_o   (list_rd_ctx),
      .rts_tse_list_rd_index_o (list_rd_index),
      .tse_rts_list_rd_path_i  (list_rd_path),
      .tse_rts_list_rd_metric_i(list_rd_metric),
      .tse_rts_leaf_valid_i    (leaf_valid),
      .tse_rts_leaf_ctx_i      (leaf_ctx),
      .tse_rts_leaf_metric_i   (leaf_metric),
      .tse_rts_leaf_path_i     (leaf_path),
      .rts_tse_init_done_o     (init_done),
      .rts_tse_init_ctx_o      (init_ctx),
      .rts_tse_start_done_o    (start_done),
      .rts_tse_start_ctx_o     (start_ctx),
      .rts_tse_start_search_o  (start_search),
      .rts_tse_start_depth_o   (start_depth),
      .rts_tse_start_mask_o    (start_mask),
      .rts_tse_start_radius_o  (start_radius),
      .llr_rts_row_req_i       (row_req),
      .llr_rts_row_ctx_i       (row_ctx),
      .rts_llr_row_gnt_o       (row_gnt),
      .rts_llr_row_valid_o     (row_valid),
      .rts_llr_row_o           (lambda_row),
      .rts_llr_ml_labels_o     (ml_labels)
  );

  spt_llr u_llr (
      .clk                (clk),
      .rst_n              (llr_rst_n),
      .tse_phase_i        (tse_phase),
      .tse_kill_i         (tse_kill),
      .tse_hdr_i          (tse_hdr),
      .tse_exhausted_i    (tse_exhausted),
      .tse_best_i         (tse_best),
      .tse_apri_i         (tse_apri),
      .tse_list_radius_i  (tse_list_radius),
      .rts_llr_ml_labels_i(ml_labels),
      .llr_rts_row_req_o  (row_req),
      .llr_rts_row_ctx_o  (row_ctx),
      .rts_llr_row_gnt_i  (row_gnt),
      .rts_llr_row_valid_i(row_valid),
      .rts_llr_row_i      (lambda_row),
      .eng_egr_res_valid_o(eng_egr_res_valid_o),
      .eng_egr_res_o      (eng_egr_res_o),
      .egr_eng_res_ready_i(egr_eng_res_ready_i),
      .llr_tse_done_o     (llr_done),
      .llr_tse_done_ctx_o (llr_done_ctx)
  );

endmodule

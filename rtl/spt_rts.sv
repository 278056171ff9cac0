module spt_rts
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  spt_ctx_phase_e                          tse_phase_i             [NumContexts],
    input  logic                                    tse_kill_i              [NumContexts],
    input  spt_load_hdr_t                           tse_hdr_i               [NumContexts],
    input  logic            [   MaxLayers-1:0][1:0] tse_qam_i               [NumContexts],
    input  logic                                    tse_exhausted_i         [NumContexts],
    input  logic            [  ListCountW-1:0]      tse_list_count_i        [NumContexts],
    input  logic            [  ListIndexW-1:0]      tse_ml_index_i          [NumContexts],
    input  logic            [     MetricW-1:0]      tse_best_i              [NumContexts],
    input  spt_apri_row_t                           tse_apri_i              [NumContexts],
    output logic                                    rts_tse_list_rd_en_o,
    output logic            [    ContextW-1:0]      rts_tse_list_rd_ctx_o,
    output logic            [  ListIndexW-1:0]      rts_tse_list_rd_index_o,
    input  logic            [       PathW-1:0]      tse_rts_list_rd_path_i,
    input  logic            [     MetricW-1:0]      tse_rts_list_rd_metric_i,
    input  logic                                    tse_rts_leaf_valid_i,
    input  logic            [    ContextW-1:0]      tse_rts_leaf_ctx_i,
    input  logic            [     MetricW-1:0]      tse_rts_leaf_metric_i,
    input  logic            [       PathW-1:0]      tse_rts_leaf_path_i,
    output logic                                    rts_tse_init_done_o,
    output logic            [    ContextW-1:0]      rts_tse_init_ctx_o,
    output logic                                    rts_tse_start_done_o,
    output logic            [    ContextW-1:0]      rts_tse_start_ctx_o,
    output logic                                    rts_tse_start_search_o,
    output logic            [      LevelW-1:0]      rts_tse_start_depth_o,
    output logic            [   PamPoints-1:0]      rts_tse_start_mask_o,
    output logic            [     RadiusW-1:0]      rts_tse_start_radius_o,
    input  logic                                    llr_rts_row_req_i,
    input  logic            [    ContextW-1:0]      llr_rts_row_ctx_i,
    output logic                                    rts_llr_row_gnt_o,
    output logic                                    rts_llr_row_valid_o,
    output spt_lambda_row_t                         rts_llr_row_o,
    output logic            [BitPositions-1:0]      rts_llr_ml_labels_o     [NumContexts]
);

  // per-context job fields of the sequencer
  logic            [    LayerCountW-1:0]      tse_layers      [NumContexts];
  logic                                       tse_flagged     [NumContexts];
  logic            [        SparseW-1:0]      tse_sparse      [NumContexts];

  // sequencer
  logic            [       ContextW-1:0]      ctx;
  logic            [    LayerCountW-1:0]      layers;
  logic            [      MaxLayers-1:0][1:0] qam;
  logic            [        SparseW-1:0]      sparse;
  logic            [   BitPositions-1:0]      ml_labels;
  logic                                       pick_take;
  logic            [       ContextW-1:0]      pick_ctx;
  logic                                       start_req;
  logic                                       init_write;
  logic                                       const_en;
  logic                                       init_clear;
  logic                                       scan;
  logic                                       class_valid;
  logic            [         LayerW-1:0]      class_layer;
  logic                                       reach_en;
  logic            [        BitPosW-1:0]      apri_bit;
  logic            [        BitPosW-1:0]      start_bit;
  spt_lambda_t                                start_lambda;
  logic            [        MetricW-1:0]      lambda_ml;
  logic            [        MetricW-1:0]      thr_radius;
  logic            [       ContextW-1:0]      apri_ctx_q;
  spt_apri_row_t                              apri_block;

  // lambda memory
  spt_lambda_row_t                            lambda_rdata;
  logic            [   BitPositions-1:0]      leaf_differ;
  logic                                       leaf_write;
  logic                                       start_read;

  // working row and a-priori test
  spt_lambda_row_t                            row_lambda_acc;
  logic            [   BitPositions-1:0]      acc_class1;
  logic            [   BitPositions-1:0]      acc_class2;
  logic                                       class1_full;
  logic            [         LayerW-1:0]      apri_row_layer;
  spt_lambda_t     [MaxBitsPerLayer-1:0]      row_apri_lambda;
  logic            [MaxBitsPerLayer-1:0]      row_apri_valid;
  logic            [   BitPositions-1:0]      apri_class2;
  logic            [        RadiusW-1:0]      reach;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      tse_layers[c]  = tse_hdr_i[c].job.layers;
      tse_flagged[c] = tse_hdr_i[c].job.apri;
      tse_sparse[c]  = tse_hdr_i[c].job.sparse;
    end
  end

  spt_rts_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tse_phase_i            (tse_phase_i),
      .tse_kill_i             (tse_kill_i),
      .tse_layers_i           (tse_layers),
      .tse_flagged_i          (tse_flagged),
      .tse_sparse_i           (tse_sparse),
      .tse_qam_i              (tse_qam_i),
      .tse_exhausted_i        (tse_exhausted_i),
      .tse_list_count_i       (tse_list_count_i),
      .tse_ml_index_i         (tse_ml_index_i),
      .rts_tse_list_rd_en_o   (rts_tse_list_rd_en_o),
      .rts_tse_list_rd_ctx_o  (rts_tse_list_rd_ctx_o),
      .rts_tse_list_rd_index_o(rts_tse_list_rd_index_o),
      .tse_rts_list_rd_path_i (tse_rts_list_rd_path_i),
      .tse_rts_leaf_ctx_i     (tse_rts_leaf_ctx_i),
      .tse_rts_leaf_path_i    (tse_rts_leaf_path_i),
      .rts_tse_init_done_o    (rts_tse_init_done_o),
      .rts_tse_init_ctx_o     (rts_tse_init_ctx_o),
      .rts_tse_start_done_o   (rts_tse_start_done_o),
      .rts_tse_start_ctx_o    (rts_tse_start_ctx_o),
      .rts_tse_start_search_o (rts_tse_start_search_o),
      .rts_tse_start_depth_o  (rts_tse_start_depth_o),
      .rts_tse_start_mask_o   (rts_tse_start_mask_o),
      .rts_tse_start_radius_o (rts_tse_start_radius_o),
      .rts_llr_ml_labels_o    (rts_llr_ml_labels_o),
      .ctx_o                  (ctx),
      .layers_o               (layers),
      .qam_o                  (qam),
      .sparse_o               (sparse),
      .ml_labels_o            (ml_labels),
      .pick_o                 (pick_take),
      .pick_ctx_o             (pick_ctx),
      .start_req_o            (start_req),
      .start_read_i           (start_read),
      .init_write_o           (init_write),
      .leaf_write_i           (leaf_write),
      .leaf_differ_o          (leaf_differ),
      .const_en_o             (const_en),
      .clear_o                (init_clear),
      .scan_o                 (scan),
      .class1_i               (acc_class1),
      .class2_i               (acc_class2),
      .class1_full_i          (class1_full),
      .class_valid_o          (class_valid),
      .class_layer_o          (class_layer),
      .apri_class2_i          (apri_class2),
      .reach_en_o             (reach_en),
      .apri_bit_o             (apri_bit),
      .reach_i                (reach),
      .bit_o                  (start_bit),
      .start_lambda_i         (start_lambda)
  );

  spt_rts_lambda u_lambda (
      .clk          (clk),
      .rst_n        (rst_n),
      .tse_kill_i   (tse_kill_i),
      .pick_i       (pick_take),
      .pick_ctx_i   (pick_ctx),
      .start_req_i  (start_req),
      .start_read_o (start_read),
      .init_write_i (init_write),
      .leaf_write_o (leaf_write),
      .acc_i        (row_lambda_acc),
      .leaf_valid_i (tse_rts_leaf_valid_i),
      .leaf_ctx_i   (tse_rts_leaf_ctx_i),
      .leaf_metric_i(tse_rts_leaf_metric_i),
      .leaf_differ_i(leaf_differ),
      .llr_req_i    (llr_rts_row_req_i),
      .llr_ctx_i    (llr_rts_row_ctx_i),
      .llr_gnt_o    (rts_llr_row_gnt_o),
      .llr_valid_o  (rts_llr_row_valid_o),
      .rdata_o      (lambda_rdata)
  );

  assign rts_llr_row_o = lambda_rdata;

  // lambda of the selected bit at the start of a constrained search
  assign start_lambda = lambda_rdata[start_bit];

  // constants of the sequencer's context
  assign lambda_ml = tse_best_i[ctx];
  assign thr_radius = tse_hdr_i[ctx].job.thr_radius;

  spt_rts_row u_row (
      .clk                     (clk),
      .const_en_i              (const_en),
      .layers_i                (layers),
      .qam_i                   (qam),
      .lambda_ml_i             (lambda_ml),
      .thr_radius_i            (thr_radius),
      .sparse_i                (sparse),
      .ml_labels_i             (ml_labels),
      .clear_i                 (init_clear),
      .scan_i                  (scan),
      .tse_rts_list_rd_path_i  (tse_rts_list_rd_path_i),
      .tse_rts_list_rd_metric_i(tse_rts_list_rd_metric_i),
      .acc_o                   (row_lambda_acc),
      .class1_o                (acc_class1),
      .class2_o                (acc_class2),
      .class1_full_o           (class1_full),
      .apri_row_i              (apri_row_layer),
      .apri_lambda_o           (row_apri_lambda),
      .apri_valid_o            (row_apri_valid)
  );

  // copy of the sequencer's context for the a-priori block selection, which has 4,096 inputs; keep
  // stops synthesis from merging it with the sequencer's own context register
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apri_ctx_q <= '0;
    end else if (pick_take) begin
      apri_ctx_q <= pick_ctx;
    end
  end

  assign apri_block = tse_apri_i[apri_ctx_q];

  spt_rts_apri u_apri (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_i      (apri_block),
      .nvar_i       (tse_hdr_i[ctx].job.nvar),
      .clip_i       (tse_hdr_i[ctx].job.clip),
      .lambda_ml_i  (lambda_ml),
      .thr_radius_i (thr_radius),
      .ml_labels_i  (ml_labels),
      .class_clear_i(init_clear),
      .class_valid_i(class_valid),
      .class_layer_i(class_layer),
      .row_o        (apri_row_layer),
      .row_lambda_i (row_apri_lambda),
      .row_valid_i  (row_apri_valid),
      .class2_o     (apri_class2),
      .reach_en_i   (reach_en),
      .bit_i        (apri_bit),
      .reach_o      (reach)
  );

endmodule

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

  localparam int unsigned StateW = 4;

  typedef enum logic [StateW-1:0] {
    RtsIdle       = 4'd0,
    RtsInitMl     = 4'd1,
    RtsInitMlData = 4'd2,
    RtsInitScan   = 4'd3,
    RtsInitWrite  = 4'd4,
    RtsStartPick  = 4'd5,
    RtsStartRead  = 4'd6,
    RtsStartWait  = 4'd7,
    RtsStartData  = 4'd8,
    RtsInitClass  = 4'd9
  } spt_rts_state_e;

  spt_rts_state_e                        state_q;
  logic            [       ContextW-1:0] seq_ctx_q;
  logic            [       ContextW-1:0] apri_ctx_q;
  logic            [       ContextW-1:0] last_pick_q;
  logic                                  settle_q;
  logic            [     ListCountW-1:0] scan_index_q;
  logic            [        BitPosW-1:0] bit_q;
  logic            [        BitPosW-1:0] apri_bit_q;
  logic            [   BitPositions-1:0] ml_labels_q     [NumContexts];
  logic            [   BitPositions-1:0] class1_q        [NumContexts];
  logic            [   BitPositions-1:0] class2_q        [NumContexts];
  logic            [        SparseW-1:0] selected_q      [NumContexts];
  logic            [    LayerCountW-1:0] class_layer_q;

  logic            [    NumContexts-1:0] request;
  logic                                  pick_valid;
  logic            [       ContextW-1:0] pick_ctx;
  logic                                  pick_take;
  logic                                  seq_kill;

  // lambda memory
  spt_lambda_row_t                       lambda_rdata;
  logic            [   BitPositions-1:0] leaf_differ;
  logic                                  leaf_write;
  logic                                  init_write;
  logic                                  start_read;

  // working row and a-priori test
  spt_lambda_row_t                       row_lambda_acc;
  logic            [   BitPositions-1:0] acc_class1;
  logic            [   BitPositions-1:0] acc_class2;
  logic            [         LayerW-1:0] apri_row_layer;
  spt_lambda_t     [MaxBitsPerLayer-1:0] row_apri_lambda;
  logic            [MaxBitsPerLayer-1:0] row_apri_valid;
  spt_apri_row_t                         apri_block;

  logic            [       ContextW-1:0] ctx;
  logic            [    LayerCountW-1:0] layers;
  logic                                  apri;
  logic                                  class_valid;
  logic                                  class1_full;
  logic            [   BitPositions-1:0] apri_class2;
  logic            [        RadiusW-1:0] reach;
  logic            [        MetricW-1:0] lambda_ml;
  logic            [   BitPositions-1:0] pending_bits;
  logic            [        BitPosW-1:0] next_bit;
  logic                                  finish;

  spt_lambda_t                           start_lambda;
  logic            [        RadiusW-1:0] start_radius;
  logic            [         LayerW-1:0] start_layer;
  logic                                  start_part;
  logic            [                1:0] start_label;
  spt_qam_e                              start_qam;
  logic            [      PamPoints-1:0] start_mask;
  logic            [         LevelW-1:0] start_depth;

  assign ctx = seq_ctx_q;
  assign layers = tse_hdr_i[ctx].job.layers;
  assign lambda_ml = tse_best_i[ctx];
  assign seq_kill = tse_kill_i[ctx];
  assign apri = tse_hdr_i[ctx].job.apri;

  // copy of the sequencer's context for the a-priori block selection, which has 4,096 inputs; keep
  // stops synthesis from merging it with the context register
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apri_ctx_q <= '0;
    end else if (pick_take) begin
      apri_ctx_q <= pick_ctx;
    end
  end

  assign apri_block = tse_apri_i[apri_ctx_q];

  // copy of the selected bit for the byte of its radius, off the lambda row selection
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apri_bit_q <= '0;
    end else if (state_q == RtsStartPick && !seq_kill && !finish) begin
      apri_bit_q <= next_bit;
    end
  end

  // round-robin over contexts waiting for the sequencer
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      request[c] = (tse_phase_i[c] == CtxInit || tse_phase_i[c] == CtxStart) && !tse_kill_i[c];
    end
    pick_valid = 1'b0;
    pick_ctx   = '0;
    for (int offset = NumContexts; offset >= 1; offset--) begin
      logic [ContextW-1:0] candidate;
      candidate = last_pick_q + ContextW'(offset);
      if (request[candidate]) begin
        pick_valid = 1'b1;
        pick_ctx   = candidate;
      end
    end
  end

  // one cycle between operations lets the context's phase move on
  assign pick_take = state_q == RtsIdle && pick_valid && !settle_q;

  // lambda memory with its reads and leaf update
  assign leaf_differ = (path_labels(
      tse_rts_leaf_path_i, tse_qam_i[tse_rts_leaf_ctx_i]
  ) ^ ml_labels_q[tse_rts_leaf_ctx_i]) & position_valid(
      tse_hdr_i[tse_rts_leaf_ctx_i].job.layers, tse_qam_i[tse_rts_leaf_ctx_i]
  );

  // the start read is asked for in the pick cycle too, so that the registered request costs no cycle
  spt_rts_lambda u_lambda (
      .clk          (clk),
      .rst_n        (rst_n),
      .tse_kill_i   (tse_kill_i),
      .pick_i       (pick_take),
      .pick_ctx_i   (pick_ctx),
      .start_req_i  (state_q == RtsStartPick || state_q == RtsStartRead),
      .start_read_o (start_read),
      .init_write_i (state_q == RtsInitWrite),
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
  assign init_write = state_q == RtsInitWrite && !leaf_write && !seq_kill;

  // working row of the list scan and its candidate classes
  spt_rts_row u_row (
      .clk                     (clk),
      .const_en_i              (state_q != RtsIdle),
      .layers_i                (layers),
      .qam_i                   (tse_qam_i[ctx]),
      .lambda_ml_i             (lambda_ml),
      .thr_radius_i            (tse_hdr_i[ctx].job.thr_radius),
      .sparse_i                (tse_hdr_i[ctx].job.sparse),
      .ml_labels_i             (ml_labels_q[ctx]),
      .clear_i                 (state_q == RtsInitMlData),
      .scan_i                  (state_q == RtsInitScan),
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

  // class-2 test of a flagged element and the radius of each constrained search
  // A flagged element's test needs a product per bit, so it runs one sorted layer a cycle after the
  // list scan. An unflagged element keeps the parallel test of the working row. When class 1 alone
  // fills the K searches, no class-2 bit is ever selected, and the test is skipped after its first
  // cycle.
  assign class_valid = state_q == RtsInitClass && class_layer_q < layers &&
      !(class_layer_q == '0 && class1_full);

  spt_rts_apri u_apri (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_i      (apri_block),
      .nvar_i       (tse_hdr_i[ctx].job.nvar),
      .clip_i       (tse_hdr_i[ctx].job.clip),
      .lambda_ml_i  (lambda_ml),
      .thr_radius_i (tse_hdr_i[ctx].job.thr_radius),
      .ml_labels_i  (ml_labels_q[ctx]),
      .class_clear_i(state_q == RtsInitMlData),
      .class_valid_i(class_valid),
      .class_layer_i(class_layer_q[LayerW-1:0]),
      .row_o        (apri_row_layer),
      .row_lambda_i (row_apri_lambda),
      .row_valid_i  (row_apri_valid),
      .class2_o     (apri_class2),
      .reach_en_i   (state_q == RtsStartRead || state_q == RtsStartWait),
      .bit_i        (apri_bit_q),
      .reach_o      (reach)
  );

  // next selected bit, missing ones first
  assign pending_bits = class1_q[ctx] != '0 ? class1_q[ctx] : class2_q[ctx];
  assign next_bit = first_set(pending_bits);
  assign finish = tse_exhausted_i[ctx] || selected_q[ctx] == tse_hdr_i[ctx].job.sparse ||
      pending_bits == '0;

  // constrained search setup
  assign start_lambda = lambda_rdata[bit_q];
  assign start_radius = start_lambda.missing || {1'b0, start_lambda.metric} >= reach ? reach :
      {1'b0, start_lambda.metric};
  assign start_layer = LayerW'(MaxLayers - 1) - bit_q[5:3];
  assign start_part = bit_q[2];
  assign start_label = bit_q[1:0];
  assign start_qam = spt_qam_e'(tse_qam_i[ctx][start_layer]);
  assign start_depth = LevelW'({LayerW'(layers - 1'b1) - start_layer, start_part});

  always_comb begin
    start_mask = pam_mask(start_qam);
    for (int u = 0; u < PamPoints; u++) begin
      logic [LabelsPerDim-1:0] labels;
      labels = sym_labels(start_qam, SymIndexW'(u));
      if (labels[start_label] == ml_labels_q[ctx][bit_q]) start_mask[u] = 1'b0;
    end
  end

  // sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= RtsIdle;
      seq_ctx_q              <= '0;
      last_pick_q            <= ContextW'(NumContexts - 1);
      settle_q               <= 1'b0;
      scan_index_q           <= '0;
      class_layer_q          <= '0;
      bit_q                  <= '0;
      rts_tse_init_done_o    <= 1'b0;
      rts_tse_init_ctx_o     <= '0;
      rts_tse_start_done_o   <= 1'b0;
      rts_tse_start_ctx_o    <= '0;
      rts_tse_start_search_o <= 1'b0;
      rts_tse_start_depth_o  <= '0;
      rts_tse_start_mask_o   <= '0;
      rts_tse_start_radius_o <= '0;
      for (int c = 0; c < NumContexts; c++) begin
        ml_labels_q[c] <= '0;
        class1_q[c]    <= '0;
        class2_q[c]    <= '0;
        selected_q[c]  <= '0;
      end
    end else begin
      rts_tse_init_done_o  <= 1'b0;
      rts_tse_start_done_o <= 1'b0;
      settle_q             <= 1'b0;

      if (state_q != RtsIdle && seq_kill) begin
        state_q <= RtsIdle;
      end else begin
        unique case (state_q)
          RtsIdle: begin
            if (pick_take) begin
              seq_ctx_q   <= pick_ctx;
              last_pick_q <= pick_ctx;
              state_q     <= tse_phase_i[pick_ctx] == CtxInit ? RtsInitMl : RtsStartPick;
            end
          end

          RtsInitMl: begin
            state_q <= RtsInitMlData;
          end

          RtsInitMlData: begin
            ml_labels_q[ctx] <= tse_list_count_i[ctx] == '0 ? '0 : path_labels(
                tse_rts_list_rd_path_i, tse_qam_i[ctx]
            );
            scan_index_q <= ListCountW'(1);
            state_q <= tse_list_count_i[ctx] == '0 ? RtsInitWrite : RtsInitScan;
          end

          RtsInitScan: begin
            if (scan_index_q == tse_list_count_i[ctx]) begin
              class_layer_q <= '0;
              state_q       <= apri ? RtsInitClass : RtsInitWrite;
            end else begin
              scan_index_q <= scan_index_q + 1'b1;
            end
          end

          // one more cycle after the last layer for its comparisons
          RtsInitClass: begin
            class_layer_q <= class_layer_q + 1'b1;
            if (class_layer_q == layers || class_layer_q == '0 && class1_full) begin
              state_q <= RtsInitWrite;
            end
          end

          RtsInitWrite: begin
            if (init_write) begin
              class1_q[ctx]       <= acc_class1;
              class2_q[ctx]       <= apri ? apri_class2 : acc_class2;
              selected_q[ctx]     <= '0;
              rts_tse_init_done_o <= 1'b1;
              rts_tse_init_ctx_o  <= ctx;
              settle_q            <= 1'b1;
              state_q             <= RtsIdle;
            end
          end

          RtsStartPick: begin
            if (finish) begin
              rts_tse_start_done_o   <= 1'b1;
              rts_tse_start_ctx_o    <= ctx;
              rts_tse_start_search_o <= 1'b0;
              settle_q               <= 1'b1;
              state_q                <= RtsIdle;
            end else begin
              bit_q           <= next_bit;
              selected_q[ctx] <= selected_q[ctx] + 1'b1;
              if (class1_q[ctx] != '0) begin
                class1_q[ctx][next_bit] <= 1'b0;
              end else begin
                class2_q[ctx][next_bit] <= 1'b0;
              end
              state_q <= start_read ? RtsStartWait : RtsStartRead;
            end
          end

          RtsStartRead: begin
            if (start_read) begin
              state_q <= RtsStartWait;
            end
          end

          RtsStartWait: begin
            state_q <= RtsStartData;
          end

          RtsStartData: begin
            rts_tse_start_done_o   <= 1'b1;
            rts_tse_start_ctx_o    <= ctx;
            rts_tse_start_search_o <= 1'b1;
            rts_tse_start_depth_o  <= start_depth;
            rts_tse_start_mask_o   <= start_mask;
            rts_tse_start_radius_o <= start_radius;
            settle_q               <= 1'b1;
            state_q                <= RtsIdle;
          end

          default: state_q <= RtsIdle;
        endcase
      end
    end
  end

  // list reads: the ml leaf, then every entry in index order
  always_comb begin
    rts_tse_list_rd_en_o    = 1'b0;
    rts_tse_list_rd_ctx_o   = ctx;
    rts_tse_list_rd_index_o = '0;
    if (state_q == RtsInitMl) begin
      rts_tse_list_rd_en_o    = 1'b1;
      rts_tse_list_rd_index_o = tse_ml_index_i[ctx];
    end else if (state_q == RtsInitMlData && tse_list_count_i[ctx] != '0) begin
      rts_tse_list_rd_en_o = 1'b1;
    end else if (state_q == RtsInitScan && scan_index_q != tse_list_count_i[ctx]) begin
      rts_tse_list_rd_en_o    = 1'b1;
      rts_tse_list_rd_index_o = ListIndexW'(scan_index_q);
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      rts_llr_ml_labels_o[c] = ml_labels_q[c];
    end
  end

endmodule

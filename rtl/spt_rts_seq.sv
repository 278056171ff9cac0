module spt_rts_seq
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  spt_ctx_phase_e                         tse_phase_i            [NumContexts],
    input  logic                                   tse_kill_i             [NumContexts],
    input  logic           [ LayerCountW-1:0]      tse_layers_i           [NumContexts],
    input  logic                                   tse_flagged_i          [NumContexts],
    input  logic           [     SparseW-1:0]      tse_sparse_i           [NumContexts],
    input  logic           [   MaxLayers-1:0][1:0] tse_qam_i              [NumContexts],
    input  logic                                   tse_exhausted_i        [NumContexts],
    input  logic           [  ListCountW-1:0]      tse_list_count_i       [NumContexts],
    input  logic           [  ListIndexW-1:0]      tse_ml_index_i         [NumContexts],
    output logic                                   rts_tse_list_rd_en_o,
    output logic           [    ContextW-1:0]      rts_tse_list_rd_ctx_o,
    output logic           [  ListIndexW-1:0]      rts_tse_list_rd_index_o,
    input  logic           [       PathW-1:0]      tse_rts_list_rd_path_i,
    input  logic           [    ContextW-1:0]      tse_rts_leaf_ctx_i,
    input  logic           [       PathW-1:0]      tse_rts_leaf_path_i,
    output logic                                   rts_tse_init_done_o,
    output logic           [    ContextW-1:0]      rts_tse_init_ctx_o,
    output logic                                   rts_tse_start_done_o,
    output logic           [    ContextW-1:0]      rts_tse_start_ctx_o,
    output logic                                   rts_tse_start_search_o,
    output logic           [      LevelW-1:0]      rts_tse_start_depth_o,
    output logic           [   PamPoints-1:0]      rts_tse_start_mask_o,
    output logic           [     RadiusW-1:0]      rts_tse_start_radius_o,
    output logic           [BitPositions-1:0]      rts_llr_ml_labels_o    [NumContexts],
    output logic           [    ContextW-1:0]      ctx_o,
    output logic           [ LayerCountW-1:0]      layers_o,
    output logic           [   MaxLayers-1:0][1:0] qam_o,
    output logic           [     SparseW-1:0]      sparse_o,
    output logic           [BitPositions-1:0]      ml_labels_o,
    output logic                                   pick_o,
    output logic           [    ContextW-1:0]      pick_ctx_o,
    output logic                                   start_req_o,
    input  logic                                   start_read_i,
    output logic                                   init_write_o,
    input  logic                                   leaf_write_i,
    output logic           [BitPositions-1:0]      leaf_differ_o,
    output logic                                   const_en_o,
    output logic                                   clear_o,
    output logic                                   scan_o,
    input  logic           [BitPositions-1:0]      class1_i,
    input  logic           [BitPositions-1:0]      class2_i,
    input  logic                                   class1_full_i,
    output logic                                   class_valid_o,
    output logic           [      LayerW-1:0]      class_layer_o,
    input  logic           [BitPositions-1:0]      apri_class2_i,
    output logic                                   reach_en_o,
    output logic           [     BitPosW-1:0]      apri_bit_o,
    input  logic           [     RadiusW-1:0]      reach_i,
    output logic           [     BitPosW-1:0]      bit_o,
    input  spt_lambda_t                            start_lambda_i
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

  spt_rts_state_e                    state_q;
  logic           [    ContextW-1:0] seq_ctx_q;
  logic           [    ContextW-1:0] last_pick_q;
  logic                              settle_q;
  logic           [  ListCountW-1:0] scan_index_q;
  logic           [     BitPosW-1:0] bit_q;
  logic           [     BitPosW-1:0] apri_bit_q;
  logic           [BitPositions-1:0] ml_labels_q   [NumContexts];
  logic           [BitPositions-1:0] class1_q      [NumContexts];
  logic           [BitPositions-1:0] class2_q      [NumContexts];
  logic           [     SparseW-1:0] selected_q    [NumContexts];
  logic           [ LayerCountW-1:0] class_layer_q;

  logic           [ NumContexts-1:0] request;
  logic                              pick_valid;
  logic           [    ContextW-1:0] pick_ctx;
  logic                              pick_take;
  logic                              seq_kill;
  logic                              init_commit;

  logic           [    ContextW-1:0] ctx;
  logic           [ LayerCountW-1:0] layers;
  logic                              apri;
  logic           [BitPositions-1:0] pending_bits;
  logic           [     BitPosW-1:0] next_bit;
  logic                              finish;

  logic           [     RadiusW-1:0] start_radius;
  logic           [      LayerW-1:0] start_layer;
  logic                              start_part;
  logic           [             1:0] start_label;
  spt_qam_e                          start_qam;
  logic           [   PamPoints-1:0] start_mask;
  logic           [      LevelW-1:0] start_depth;

  assign ctx = seq_ctx_q;
  assign layers = tse_layers_i[ctx];
  assign seq_kill = tse_kill_i[ctx];
  assign apri = tse_flagged_i[ctx];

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
  end

  spt_rr_pick #(
      .Count(NumContexts)
  ) u_pick (
      .request_i(request),
      .last_i   (last_pick_q),
      .valid_o  (pick_valid),
      .index_o  (pick_ctx)
  );

  // one cycle between operations lets the context's phase move on
  assign pick_take = state_q == RtsIdle && pick_valid && !settle_q;

  // the start read is asked for in the pick cycle too, so that the registered request costs no cycle
  assign start_req_o = state_q == RtsStartPick || state_q == RtsStartRead;

  // a leaf update holds the write port
  assign init_commit = state_q == RtsInitWrite && !leaf_write_i && !seq_kill;

  // controls of the parts
  assign pick_o = pick_take;
  assign pick_ctx_o = pick_ctx;
  assign init_write_o = state_q == RtsInitWrite;
  assign const_en_o = state_q != RtsIdle;
  assign clear_o = state_q == RtsInitMlData;
  assign scan_o = state_q == RtsInitScan;
  assign reach_en_o = state_q == RtsStartRead || state_q == RtsStartWait;
  assign class_layer_o = class_layer_q[LayerW-1:0];
  assign apri_bit_o = apri_bit_q;
  assign bit_o = bit_q;

  assign ctx_o = ctx;
  assign layers_o = layers;
  assign qam_o = tse_qam_i[ctx];
  assign sparse_o = tse_sparse_i[ctx];
  assign ml_labels_o = ml_labels_q[ctx];

  // label difference of a constrained-search leaf
  assign leaf_differ_o = (path_labels(
      tse_rts_leaf_path_i, tse_qam_i[tse_rts_leaf_ctx_i]
  ) ^ ml_labels_q[tse_rts_leaf_ctx_i]) & position_valid(
      tse_layers_i[tse_rts_leaf_ctx_i], tse_qam_i[tse_rts_leaf_ctx_i]
  );

  // class-2 test of a flagged element
  // A flagged element's test needs a product per bit, so it runs one sorted layer a cycle after the
  // list scan. An unflagged element keeps the parallel test of the working row. When class 1 alone
  // fills the K searches, no class-2 bit is ever selected, and the test is skipped after its first
  // cycle.
  assign class_valid_o = state_q == RtsInitClass && class_layer_q < layers &&
      !(class_layer_q == '0 && class1_full_i);

  // next selected bit, missing ones first
  assign pending_bits = class1_q[ctx] != '0 ? class1_q[ctx] : class2_q[ctx];
  assign next_bit = first_set(pending_bits);
  assign finish = tse_exhausted_i[ctx] || selected_q[ctx] == tse_sparse_i[ctx] ||
      pending_bits == '0;

  // constrained search setup
  assign start_radius = start_lambda_i.missing || {1'b0, start_lambda_i.metric} >= reach_i ?
      reach_i : {1'b0, start_lambda_i.metric};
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
            if (class_layer_q == layers || class_layer_q == '0 && class1_full_i) begin
              state_q <= RtsInitWrite;
            end
          end

          RtsInitWrite: begin
            if (init_commit) begin
              class1_q[ctx]       <= class1_i;
              class2_q[ctx]       <= apri ? apri_class2_i : class2_i;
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
              state_q <= start_read_i ? RtsStartWait : RtsStartRead;
            end
          end

          RtsStartRead: begin
            if (start_read_i) begin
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

module spt_llr
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  spt_ctx_phase_e                      tse_phase_i        [NumContexts],
    input  logic                                tse_kill_i         [NumContexts],
    input  spt_load_hdr_t                       tse_hdr_i          [NumContexts],
    input  logic                                tse_exhausted_i    [NumContexts],
    input  logic             [     MetricW-1:0] tse_best_i         [NumContexts],
    input  spt_apri_row_t                       tse_apri_i         [NumContexts],
    input  logic             [     MetricW-1:0] tse_list_radius_i  [NumContexts],
    input  logic             [BitPositions-1:0] rts_llr_ml_labels_i[NumContexts],
    output logic                                llr_rts_row_req_o,
    output logic             [    ContextW-1:0] llr_rts_row_ctx_o,
    input  logic                                rts_llr_row_gnt_i,
    input  logic                                rts_llr_row_valid_i,
    input  spt_lambda_row_t                     rts_llr_row_i,
    output logic                                eng_egr_res_valid_o,
    output spt_result_beat_t                    eng_egr_res_o,
    input  logic                                egr_eng_res_ready_i,
    output logic                                llr_tse_done_o,
    output logic             [    ContextW-1:0] llr_tse_done_ctx_o
);

  localparam int unsigned BeatW = 2;
  localparam int unsigned ProductFullW = MetricW + InvMantW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ExtrinsicW = LlrW + 2;

  typedef enum logic [1:0] {
    LlrIdle = 2'd0,
    LlrRead = 2'd1,
    LlrWait = 2'd2,
    LlrRun  = 2'd3
  } spt_llr_state_e;

  spt_llr_state_e                      state_q;
  logic             [    ContextW-1:0] ctx_q;
  logic             [    ContextW-1:0] last_pick_q;
  logic                                settle_q;
  spt_lambda_row_t                     row_q;
  logic             [BitPositions-1:0] ml_labels_q;
  spt_load_hdr_t                       hdr_q;
  logic                                exhausted_q;
  logic             [     MetricW-1:0] lambda_ml_q;
  logic             [     MetricW-1:0] list_radius_q;
  logic             [      LayerW-1:0] inverse_q       [MaxLayers];
  logic             [   BitCountW-1:0] total_bits_q;
  logic             [       BeatW-1:0] last_beat_q;

  // bit walk in output order
  logic             [      LayerW-1:0] walk_layer_q;
  logic             [             2:0] walk_bit_q;
  logic             [   BitCountW-1:0] walk_index_q;
  logic                                walk_active_q;
  logic                                walk_issue;
  logic                                walk_beat_end;
  logic             [             3:0] layer_bits;
  logic             [      LayerW-1:0] walk_sorted;
  logic             [     BitPosW-1:0] walk_position;

  logic             [ NumContexts-1:0] request;
  logic                                pick_valid;
  logic             [    ContextW-1:0] pick_ctx;

  // magnitude pipeline
  logic                                valid_m1;
  logic             [   BitCountW-1:0] index_m1;
  logic                                sign_m1;
  logic             [     MetricW-1:0] delta_m1;
  logic             [     BitPosW-1:0] position_m1;
  logic             [        LlrW-1:0] apri_m1;
  logic                                valid_m2;
  logic             [   BitCountW-1:0] index_m2;
  logic                                sign_m2;
  logic             [ProductFullW-1:0] product_m2;
  logic             [        LlrW-1:0] apri_m2;
  logic signed      [  ExtrinsicW-1:0] upper_m2;
  logic signed      [  ExtrinsicW-1:0] lower_m2;
  logic             [  ProductFullW:0] rounded_m2;
  logic             [  ProductFullW:0] scaled_m2;
  logic                                over_m2;
  logic                                under_m2;
  logic             [        LlrW-1:0] inside_m2;
  logic             [        LlrW-1:0] clipped_m2;
  logic             [        LlrW-1:0] byte_m2;
  spt_lambda_t                         walk_lambda;
  logic             [     MetricW-1:0] walk_delta;
  logic             [     MetricW-1:0] walk_gap;

  // beat assembly and output
  logic             [    LlrDataW-1:0] assembly_q;
  logic                                assembly_full_q;
  logic             [       BeatW-1:0] assembly_beat_q;
  logic             [   BitCountW-1:0] landed_q;
  logic                                out_valid_q;
  spt_result_beat_t                    out_q;
  logic                                out_take;
  logic                                beat_landed;
  logic                                kill;

  assign kill = state_q != LlrIdle && tse_kill_i[ctx_q];

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      request[c] = tse_phase_i[c] == CtxOut && !tse_kill_i[c];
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

  assign llr_rts_row_req_o = state_q == LlrRead;
  assign llr_rts_row_ctx_o = ctx_q;

  // element set-up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= LlrIdle;
      ctx_q       <= '0;
      last_pick_q <= ContextW'(NumContexts - 1);
      settle_q    <= 1'b0;
    end else begin
      settle_q <= 1'b0;
      if (kill) begin
        state_q <= LlrIdle;
      end else begin
        unique case (state_q)
          LlrIdle: begin
            if (pick_valid && !settle_q) begin
              ctx_q       <= pick_ctx;
              last_pick_q <= pick_ctx;
              state_q     <= LlrRead;
            end
          end
          LlrRead: begin
            if (rts_llr_row_gnt_i) state_q <= LlrWait;
          end
          LlrWait: begin
            if (rts_llr_row_valid_i) state_q <= LlrRun;
          end
          default: begin
            if (out_take && out_q.last) begin
              state_q  <= LlrIdle;
              settle_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LlrRead) begin
      hdr_q         <= tse_hdr_i[ctx_q];
      exhausted_q   <= tse_exhausted_i[ctx_q];
      lambda_ml_q   <= tse_best_i[ctx_q];
      list_radius_q <= tse_list_radius_i[ctx_q];
      ml_labels_q   <= rts_llr_ml_labels_i[ctx_q];
    end
    if (state_q == LlrWait && rts_llr_row_valid_i) begin
      row_q <= rts_llr_row_i;
    end
  end

  // sorted layer of every original layer, and the element's bit count
  always_ff @(posedge clk) begin
    if (state_q == LlrWait) begin
      logic [BitCountW-1:0] total;
      total = '0;
      for (int l = 0; l < MaxLayers; l++) begin
        inverse_q[l] <= '0;
        if (LayerCountW'(l) < hdr_q.job.layers) begin
          total = total + BitCountW'(qam_bits(spt_qam_e'(hdr_q.job.qam[l])));
        end
      end
      for (int k = 0; k < MaxLayers; k++) begin
        if (LayerCountW'(k) < hdr_q.job.layers) begin
          inverse_q[hdr_q.job.perm[k]] <= LayerW'(k);
        end
      end
      total_bits_q <= total;
      last_beat_q  <= BeatW'((total - 1'b1) >> 4);
    end
  end

  // one bit a cycle while the assembly buffer has room
  assign layer_bits = qam_bits(spt_qam_e'(hdr_q.job.qam[walk_layer_q]));
  assign walk_beat_end = walk_index_q[3:0] == 4'hf || walk_index_q == total_bits_q - 1'b1;
  assign walk_issue = walk_active_q && !kill;
  assign walk_sorted = inverse_q[walk_layer_q];
  assign walk_position = {LayerW'(MaxLayers - 1) - walk_sorted, walk_bit_q[0], walk_bit_q[2:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_layer_q  <= '0;
      walk_bit_q    <= '0;
      walk_index_q  <= '0;
    end else if (kill) begin
      walk_active_q <= 1'b0;
    end else if (state_q == LlrWait && rts_llr_row_valid_i) begin
      walk_active_q <= 1'b1;
      walk_layer_q  <= '0;
      walk_bit_q    <= '0;
      walk_index_q  <= '0;
    end else if (walk_issue) begin
      walk_index_q <= walk_index_q + 1'b1;
      if ({1'b0, walk_bit_q} == layer_bits - 1'b1) begin
        walk_bit_q   <= '0;
        walk_layer_q <= walk_layer_q + 1'b1;
      end else begin
        walk_bit_q <= walk_bit_q + 1'b1;
      end
      // the next beat waits until this one has left the assembly buffer
      if (walk_beat_end) begin
        walk_active_q <= 1'b0;
      end
    end else if (state_q == LlrRun && !walk_active_q && landed_q == walk_index_q &&
                 !assembly_full_q && walk_index_q != total_bits_q) begin
      walk_active_q <= 1'b1;
    end
  end

  // delta, clipped to the list radius (C + amax) v, whose magnitude reaches every bit's C + |a|
  assign walk_lambda = row_q[walk_position];
  assign walk_gap = walk_lambda.metric > lambda_ml_q ? walk_lambda.metric - lambda_ml_q : '0;
  always_comb begin
    walk_delta = list_radius_q;
    if (!walk_lambda.missing && walk_gap < list_radius_q) begin
      walk_delta = walk_gap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
    end else begin
      valid_m1 <= walk_issue;
      valid_m2 <= valid_m1 && !kill;
    end
  end

  // the a-priori byte is picked from a registered position, to keep its 4,096 mux inputs off the
  // walk position, which already selects the counter-hypothesis row
  assign apri_m1 = tse_apri_i[ctx_q][position_m1];

  always_ff @(posedge clk) begin
    if (walk_issue) begin
      index_m1 <= walk_index_q;
      sign_m1 <= ml_labels_q[walk_position];
      delta_m1 <= walk_delta;
      position_m1 <= walk_position;
    end
    if (valid_m1) begin
      logic signed [ExtrinsicW-1:0] apri;
      index_m2   <= index_m1;
      sign_m2    <= sign_m1;
      product_m2 <= ProductFullW'(delta_m1) * ProductFullW'(hdr_q.job.inv_mant);
      apri = ExtrinsicW'($signed(apri_m1));
      if (sign_m1) apri = -apri;
      apri_m2  <= LlrW'(apri);
      upper_m2 <= ExtrinsicW'(hdr_q.job.clip) + apri;
      lower_m2 <= apri - ExtrinsicW'(hdr_q.job.clip);
    end
  end

  // scale and round the magnitude, then form the byte
  // With s the sign of the ml label and Q the rounded quotient, the byte clamp(s min(C + |a|, Q) - a)
  // equals s clamp(Q - s a) with both clamps to [-C, C], because min(C + |a|, Q) differs from Q
  // only where either form saturates. The bounds C + s a and s a - C come from the previous stage,
  // and between them Q - s a fits the byte, so it is formed modulo 256.
  assign rounded_m2 = {1'b0, product_m2} + ((ProductFullW + 1)'(1) << (hdr_q.job.inv_shift + 15));
  assign scaled_m2 = rounded_m2 >> (ShiftW'(hdr_q.job.inv_shift) + ShiftW'(16));
  assign over_m2 = upper_m2 < 0 || scaled_m2 > (ProductFullW + 1)'(unsigned'(upper_m2));
  assign under_m2 = lower_m2 > 0 && scaled_m2 < (ProductFullW + 1)'(unsigned'(lower_m2));
  assign inside_m2 = scaled_m2[LlrW-1:0] - apri_m2;
  always_comb begin
    clipped_m2 = inside_m2;
    if (over_m2) clipped_m2 = LlrW'(hdr_q.job.clip);
    if (under_m2) clipped_m2 = -LlrW'(hdr_q.job.clip);
  end

  assign byte_m2 = sign_m2 ? -clipped_m2 : clipped_m2;

  assign beat_landed = valid_m2 && (index_m2[3:0] == 4'hf || index_m2 == total_bits_q - 1'b1);
  assign out_take = out_valid_q && egr_eng_res_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_full_q <= 1'b0;
      assembly_beat_q <= '0;
      landed_q        <= '0;
      out_valid_q     <= 1'b0;
    end else if (kill || state_q == LlrIdle) begin
      assembly_full_q <= 1'b0;
      assembly_beat_q <= '0;
      landed_q        <= '0;
      out_valid_q     <= 1'b0;
    end else begin
      if (valid_m2) begin
        landed_q <= landed_q + 1'b1;
      end
      if (out_take) begin
        out_valid_q <= 1'b0;
      end
      if (assembly_full_q && (!out_valid_q || out_take)) begin
        assembly_full_q <= 1'b0;
        assembly_beat_q <= assembly_beat_q + 1'b1;
        out_valid_q     <= 1'b1;
      end else if (beat_landed) begin
        assembly_full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LlrWait) begin
      assembly_q <= '0;
    end else if (assembly_full_q && (!out_valid_q || out_take)) begin
      assembly_q <= '0;
    end else if (valid_m2) begin
      assembly_q[index_m2[3:0]*LlrW+:LlrW] <= byte_m2;
    end
  end

  always_ff @(posedge clk) begin
    if (assembly_full_q && (!out_valid_q || out_take)) begin
      out_q.tenant <= hdr_q.tenant;
      out_q.rob <= hdr_q.rob;
      out_q.beat <= assembly_beat_q;
      out_q.last <= assembly_beat_q == last_beat_q;
      out_q.bytes       <= assembly_beat_q == last_beat_q ?
          5'(total_bits_q - {assembly_beat_q, 4'h0}) : 5'd16;
      out_q.tag <= hdr_q.elem.tag;
      out_q.last_of_job <= hdr_q.elem.last_of_job;
      out_q.exhausted <= exhausted_q;
      out_q.data <= assembly_q;
    end
  end

  assign eng_egr_res_valid_o = out_valid_q;
  assign eng_egr_res_o       = out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tse_done_o     <= 1'b0;
      llr_tse_done_ctx_o <= '0;
    end else begin
      llr_tse_done_o     <= out_take && out_q.last && !kill;
      llr_tse_done_ctx_o <= ctx_q;
    end
  end

endmodule

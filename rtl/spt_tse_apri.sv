module spt_tse_apri
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           load_apri_wen_i,
    input  logic            [ContextW-1:0] load_apri_ctx_i,
    input  spt_apri_row_t                  load_apri_i,
    input  logic            [   ClipW-1:0] ctx_clip_i     [NumContexts],
    input  logic            [   NvarW-1:0] ctx_nvar_i     [NumContexts],
    input  logic                           rd_en_i,
    input  logic            [ContextW-1:0] rd_ctx_i,
    input  logic            [  LayerW-1:0] rd_layer_i,
    input  logic                           rd_part_i,
    output spt_apri_level_t                rd_level_o,
    output spt_apri_row_t                  apri_o         [NumContexts],
    output logic            [ MetricW-1:0] list_radius_o  [NumContexts]
);

  spt_apri_row_t                block_q        [ NumContexts];
  logic          [ContextW-1:0] rd_ctx_q;
  logic          [  LayerW-1:0] rd_layer_q;
  logic                         rd_part_q;
  logic          [  LayerW-1:0] rd_row;
  logic          [ApriMagW-1:0] magnitude      [BitPositions];
  logic          [ApriMagW-1:0] largest;
  logic                         radius_valid_q;
  logic          [ContextW-1:0] radius_ctx_q;
  logic          [ApriMagW-1:0] largest_q;
  logic          [    LlrW-1:0] radius_limit;
  logic          [ MetricW-1:0] radius_value;
  logic          [ MetricW-1:0] radius_q       [ NumContexts];

  // blocks of the loaded elements, written once per element before its search starts
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (load_apri_wen_i && load_apri_ctx_i == ContextW'(c)) begin
        block_q[c] <= load_apri_i;
      end
    end
  end

  // level read, data in the cycle after the issue like the row memories
  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_ctx_q   <= rd_ctx_i;
      rd_layer_q <= rd_layer_i;
      rd_part_q  <= rd_part_i;
    end
  end

  // tree row 7 - layer holds the layer's bytes, real part first
  assign rd_row = LayerW'(MaxLayers - 1) - rd_layer_q;
  assign rd_level_o = block_q[rd_ctx_q][{rd_row, rd_part_q, 2'b00}+:LabelsPerDim];

  // list radius (C + amax) v, formed in the two cycles after the block is written, amax by a tree
  // of pairwise maxima
  always_comb begin
    for (int i = 0; i < BitPositions; i++) begin
      magnitude[i] = apri_magnitude(load_apri_i[i]);
    end
    for (int width = BitPositions / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        magnitude[i] = magnitude[2*i+1] > magnitude[2*i] ? magnitude[2*i+1] : magnitude[2*i];
      end
    end
    largest = magnitude[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radius_valid_q <= 1'b0;
    end else begin
      radius_valid_q <= load_apri_wen_i;
    end
  end

  always_ff @(posedge clk) begin
    if (load_apri_wen_i) begin
      radius_ctx_q <= load_apri_ctx_i;
      largest_q    <= largest;
    end
  end

  // C + amax is at most 127 + 128
  assign radius_limit = LlrW'(ctx_clip_i[radius_ctx_q]) + LlrW'(largest_q);
  assign radius_value = RadiusProductW'(radius_limit) * RadiusProductW'(ctx_nvar_i[radius_ctx_q]);

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (radius_valid_q && radius_ctx_q == ContextW'(c)) begin
        radius_q[c] <= radius_value;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      apri_o[c]        = block_q[c];
      list_radius_o[c] = radius_q[c];
    end
  end

endmodule

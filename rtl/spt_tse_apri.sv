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

  localparam int unsigned RowBytes = MaxBitsPerLayer;

  spt_apri_row_t                block_q         [NumContexts];
  logic          [ContextW-1:0] rd_ctx_q;
  logic          [  LayerW-1:0] rd_layer_q;
  logic                         rd_part_q;
  logic          [  LayerW-1:0] rd_row;
  logic          [ApriMagW-1:0] magnitude       [   RowBytes];
  logic          [ApriMagW-1:0] row_largest     [  MaxLayers];
  logic          [ApriMagW-1:0] largest;
  logic                         largest_valid_q;
  logic          [ContextW-1:0] largest_ctx_q;
  logic          [ApriMagW-1:0] row_largest_q   [  MaxLayers];
  logic                         limit_valid_q;
  logic          [ContextW-1:0] limit_ctx_q;
  logic          [    LlrW-1:0] limit_q;
  logic          [ MetricW-1:0] radius_value;
  logic          [ MetricW-1:0] radius_q        [NumContexts];

  // blocks of the loaded elements, written once per element before its search starts
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (load_apri_wen_i && load_apri_ctx_i == ContextW'(c)) begin
        block_q[c] <= load_apri_i;
      end
    end
  end

  // level read, data in the cycle after the issue like the row memories
  // The address flops equal the pipeline's own context and layer flops, and keep stops synthesis
  // from merging them, which would hang the 4,096 inputs of this read on the stage-1 row select.
  (* keep *)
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

  // list radius (C + amax) v in three steps after the block is written: the largest |a| of each
  // tree row, then of the block plus C, then the product
  always_comb begin
    for (int row = 0; row < MaxLayers; row++) begin
      for (int i = 0; i < RowBytes; i++) begin
        magnitude[i] = apri_magnitude(load_apri_i[row*RowBytes+i]);
      end
      for (int width = RowBytes / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) begin
          magnitude[i] = magnitude[2*i+1] > magnitude[2*i] ? magnitude[2*i+1] : magnitude[2*i];
        end
      end
      row_largest[row] = magnitude[0];
    end
  end

  always_comb begin
    logic [ApriMagW-1:0] pair[MaxLayers];
    pair = row_largest_q;
    for (int width = MaxLayers / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        pair[i] = pair[2*i+1] > pair[2*i] ? pair[2*i+1] : pair[2*i];
      end
    end
    largest = pair[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      largest_valid_q <= 1'b0;
      limit_valid_q   <= 1'b0;
    end else begin
      largest_valid_q <= load_apri_wen_i;
      limit_valid_q   <= largest_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (load_apri_wen_i) begin
      largest_ctx_q <= load_apri_ctx_i;
      row_largest_q <= row_largest;
    end
    if (largest_valid_q) begin
      limit_ctx_q <= largest_ctx_q;
      limit_q     <= LlrW'(ctx_clip_i[largest_ctx_q]) + LlrW'(largest);
    end
  end

  // C + amax is at most 127 + 128
  assign radius_value = RadiusProductW'(limit_q) * RadiusProductW'(ctx_nvar_i[limit_ctx_q]);

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (limit_valid_q && limit_ctx_q == ContextW'(c)) begin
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

module spt_rts_apri
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  spt_apri_row_t                       block_i,
    input  logic          [          NvarW-1:0] nvar_i,
    input  logic          [          ClipW-1:0] clip_i,
    input  logic          [        MetricW-1:0] lambda_ml_i,
    input  logic          [        MetricW-1:0] thr_radius_i,
    input  logic          [   BitPositions-1:0] ml_labels_i,
    input  logic                                class_clear_i,
    input  logic                                class_valid_i,
    input  logic          [         LayerW-1:0] class_layer_i,
    output logic          [         LayerW-1:0] row_o,
    input  spt_lambda_t   [MaxBitsPerLayer-1:0] row_lambda_i,
    input  logic          [MaxBitsPerLayer-1:0] row_valid_i,
    output logic          [   BitPositions-1:0] class2_o,
    input  logic                                reach_en_i,
    input  logic          [        BitPosW-1:0] bit_i,
    output logic          [        RadiusW-1:0] reach_o
);

  localparam int unsigned SignedApriW = LlrW + 1;
  localparam int unsigned SignedProductW = ApriProductW + 1;
  localparam int unsigned ExtrinsicW = MetricW + 2;
  localparam int unsigned RowBytes = MaxBitsPerLayer;

  spt_apri_row_t                                block_q;
  logic          [         NvarW-1:0]           nvar_q;
  logic          [         ClipW-1:0]           clip_q;
  logic          [       MetricW-1:0]           lambda_ml_q;
  logic          [  BitPositions-1:0]           labels_q;
  logic          [        LayerW-1:0]           row;
  logic          [      RowBytes-1:0][LlrW-1:0] row_bytes;
  logic          [      RowBytes-1:0]           row_labels;
  logic signed   [SignedProductW-1:0]           product       [RowBytes];
  logic                                         stage_valid_q;
  logic          [        LayerW-1:0]           stage_row_q;
  logic signed   [SignedProductW-1:0]           product_q     [RowBytes];
  logic signed   [    ExtrinsicW-1:0]           lower_q;
  logic signed   [    ExtrinsicW-1:0]           upper_q;
  logic          [      RowBytes-1:0]           row_class2;
  logic          [  BitPositions-1:0]           class2_q;
  logic          [          LlrW-1:0]           reach_limit;
  logic          [         MetricW:0]           reach_sum;
  logic          [       RadiusW-1:0]           reach_q;

  // the sequencer's context, a cycle behind like its own constants
  // A context's block, labels and constants do not change while the sequencer serves it, and the
  // first use comes two cycles after the pick, so the copies cost no cycle and keep the selection
  // by context out of the product paths.
  always_ff @(posedge clk) begin
    block_q     <= block_i;
    nvar_q      <= nvar_i;
    clip_q      <= clip_i;
    lambda_ml_q <= lambda_ml_i;
    labels_q    <= ml_labels_i;
  end

  // class-2 test on one sorted layer: its eight positions form tree row 7 - layer
  // With s the sign of the ml label, |E| < T becomes lambda_ML - T < lambda_bar - s a v <
  // lambda_ML + T, so one product a v per position serves both bounds.
  assign row = LayerW'(MaxLayers - 1) - class_layer_i;
  assign row_bytes = block_q[row*RowBytes+:RowBytes];
  assign row_labels = labels_q[row*RowBytes+:RowBytes];

  always_comb begin
    for (int i = 0; i < RowBytes; i++) begin
      logic signed [SignedApriW-1:0] value;
      value = SignedApriW'($signed(row_bytes[i]));
      if (row_labels[i]) value = -value;
      product[i] = SignedProductW'(value * $signed({1'b0, nvar_q}));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= class_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (class_valid_i) begin
      stage_row_q <= row;
      product_q   <= product;
    end
  end

  // bounds of the element, a cycle behind the context like the sequencer's own constants
  always_ff @(posedge clk) begin
    lower_q <= ExtrinsicW'(lambda_ml_i) - ExtrinsicW'(thr_radius_i);
    upper_q <= ExtrinsicW'(lambda_ml_i) + ExtrinsicW'(thr_radius_i);
  end

  // the working row registers the layer's positions beside its products
  assign row_o = row;

  always_comb begin
    for (int i = 0; i < RowBytes; i++) begin
      logic signed [ExtrinsicW-1:0] shifted;
      shifted = ExtrinsicW'(row_lambda_i[i].metric) - ExtrinsicW'(product_q[i]);
      row_class2[i] = row_valid_i[i] && !row_lambda_i[i].missing && shifted > lower_q &&
          shifted < upper_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class2_q <= '0;
    end else if (class_clear_i) begin
      class2_q <= '0;
    end else if (stage_valid_q) begin
      class2_q[stage_row_q*RowBytes+:RowBytes] <= row_class2;
    end
  end

  assign class2_o = class2_q;

  // radius of a constrained search, lambda_ML + (C + |a_b|) v saturated to 36 bits
  assign reach_limit = LlrW'(clip_q) + apri_magnitude(block_q[bit_i]);
  assign reach_sum = (MetricW + 1)'(lambda_ml_q) + (MetricW + 1)'(reach_limit) * (MetricW + 1)'(nvar_q);

  always_ff @(posedge clk) begin
    if (reach_en_i) begin
      reach_q <= {1'b0, usat_metric(reach_sum)};
    end
  end

  assign reach_o = reach_q;

endmodule

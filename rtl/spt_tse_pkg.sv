// constants shared by the engine's modules, so a module linted alone leaves some unused
/* verilator lint_off UNUSEDPARAM */
package spt_tse_pkg;

  import spt_pkg::*;

  // symbols of one real dimension
  localparam int unsigned PamPoints = 16;
  localparam int unsigned SymIndexW = 4;
  localparam int unsigned SymValueW = 6;
  localparam int unsigned LabelsPerDim = 4;

  // path: one symbol index per (sorted layer, part), slot 2m + part
  localparam int unsigned PathSlots = 2 * MaxLayers;
  localparam int unsigned PathW = PathSlots * SymIndexW;

  // bit positions in tree order: (7 - m) * 8 + part * 4 + label
  localparam int unsigned BitPositions = MaxBits;
  localparam int unsigned BitPosW = 6;

  localparam int unsigned RadiusW = MetricW + 1;
  localparam logic [RadiusW-1:0] RadiusInfinite = RadiusW'(1) << MetricW;
  localparam logic [MetricW-1:0] MetricMax = '1;

  // context rows, one per (context, sorted layer), even and odd layers in separate memories
  localparam int unsigned RowSlots = MaxLayers - 1;
  localparam int unsigned RowAddrW = ContextW + 2;
  localparam int unsigned RowDepth = NumContexts * MaxLayers / 2;

  localparam int unsigned ListIndexW = 4;
  localparam int unsigned PdAddrW = ContextW + LevelW;

  localparam int unsigned ProductW = RW + SymValueW;
  localparam int unsigned InterferenceW = ProductW + 4;
  localparam int unsigned CenterW = 16;
  localparam int unsigned SquareW = 2 * ResidualW;
  localparam int unsigned CrossW = ResidualW + RW + 2;
  localparam int unsigned LinearW = CrossW + 5;
  localparam int unsigned EnergyTermW = MetricW + 9;

  // a-priori penalty: |a| times v per label, pair sums with the parent's distance, and the sum
  localparam int unsigned ApriMagW = LlrW;
  localparam int unsigned ApriProductW = NvarW + ApriMagW - 1;
  localparam int unsigned LabelPairs = 4;
  localparam int unsigned PairLowW = MetricW + 1;
  localparam int unsigned PairHighW = ApriProductW + 1;
  localparam int unsigned PenaltyMetricW = MetricW + 2;
  localparam int unsigned RadiusProductW = NvarW + LlrW;

  // counter-hypothesis metric: missing flag above the metric
  typedef struct packed {
    logic               missing;
    logic [MetricW-1:0] metric;
  } spt_lambda_t;

  typedef spt_lambda_t [BitPositions-1:0] spt_lambda_row_t;

  // a-priori bytes of an element, one per bit position in tree order, zero where no bit is coded
  typedef logic [BitPositions-1:0][LlrW-1:0] spt_apri_row_t;

  // a-priori bytes of one real level, labels 0 to 3 of its part
  typedef logic [LabelsPerDim-1:0][LlrW-1:0] spt_apri_level_t;

  typedef struct packed {
    logic [RowSlots-1:0][2*RW-1:0] rs;
    logic [2*VecW-1:0]             ybar;
    spt_layer_const_t              lc;
  } spt_tse_row_t;

  localparam int unsigned RowW = $bits(spt_tse_row_t);

  typedef enum logic [2:0] {
    CtxFree   = 3'd0,
    CtxLoad   = 3'd1,
    CtxCopy   = 3'd2,
    CtxSearch = 3'd3,
    CtxInit   = 3'd4,
    CtxStart  = 3'd5,
    CtxOut    = 3'd6
  } spt_ctx_phase_e;

  // expansion travelling down the partial-distance pipeline
  typedef struct packed {
    logic [ContextW-1:0]  ctx;
    logic                 gen;
    logic [LevelW-1:0]    depth;
    logic [LayerW-1:0]    layer;
    logic                 part;
    logic                 leaf;
    logic                 constrained;
    spt_qam_e             qam;
    logic                 fresh;
    logic [PamPoints-1:0] allowed;
    logic [PamPoints-1:0] remaining;
    logic [SymIndexW-1:0] first;
    logic                 up;
  } spt_tse_op_t;

  // issue fields of a context's current level, registered beside its depth
  typedef struct packed {
    logic [LayerW-1:0]    layer;
    spt_qam_e             qam;
    logic                 leaf;
    logic [PamPoints-1:0] allowed;
  } spt_tse_level_t;

  // child chosen in the pipeline and the level's order state after it
  typedef struct packed {
    logic [SymIndexW-1:0] index;
    logic [PamPoints-1:0] remaining;
    logic [SymIndexW-1:0] first;
    logic                 up;
  } spt_tse_child_t;

  function automatic logic signed [SymValueW-1:0] sym_value(spt_qam_e qam,
                                                            logic [SymIndexW-1:0] index);
    sym_value = $signed({1'b0, index, 1'b0}) - $signed({2'b00, qam_amax(qam)});
  endfunction

  function automatic logic [PamPoints-1:0] pam_mask(spt_qam_e qam);
    unique case (qam)
      QamQpsk: pam_mask = 16'h0003;
      Qam16:   pam_mask = 16'h000f;
      Qam64:   pam_mask = 16'h00ff;
      default: pam_mask = 16'hffff;
    endcase
  endfunction

  function automatic logic [LabelsPerDim-1:0] label_valid(spt_qam_e qam);
    unique case (qam)
      QamQpsk: label_valid = 4'b0001;
      Qam16:   label_valid = 4'b0011;
      Qam64:   label_valid = 4'b0111;
      default: label_valid = 4'b1111;
    endcase
  endfunction

  // labels b0, b2, b4, b6 of a real part (b1, b3, b5, b7 of an imaginary part)
  function automatic logic [LabelsPerDim-1:0] sym_labels(spt_qam_e qam,
                                                         logic [SymIndexW-1:0] index);
    logic signed [SymValueW-1:0] value;
    logic [SymValueW-1:0] magnitude;
    value = sym_value(qam, index);
    magnitude = value < 0 ? SymValueW'(-value) : SymValueW'(value);
    sym_labels = '0;
    sym_labels[0] = value < 0;
    unique case (qam)
      QamQpsk: ;
      Qam16:   sym_labels[1] = magnitude == 3;
      Qam64: begin
        sym_labels[1] = magnitude >= 5;
        sym_labels[2] = magnitude == 1 || magnitude == 7;
      end
      default: begin
        sym_labels[1] = magnitude >= 9;
        sym_labels[2] = magnitude == 1 || magnitude == 3 || magnitude == 13 || magnitude == 15;
        sym_labels[3] = magnitude == 1 || magnitude == 7 || magnitude == 9 || magnitude == 15;
      end
    endcase
  endfunction

  // magnitude of a signed byte, 128 for -128
  function automatic logic [ApriMagW-1:0] apri_magnitude(logic [LlrW-1:0] value);
    apri_magnitude = value[LlrW-1] ? ApriMagW'(-value) : ApriMagW'(value);
  endfunction

  // labels of a whole path, indexed by tree-order bit position
  function automatic logic [BitPositions-1:0] path_labels(logic [PathW-1:0] path,
                                                          logic [MaxLayers-1:0][1:0] qam_sorted);
    logic [LabelsPerDim-1:0] labels;
    path_labels = '0;
    for (int m = 0; m < MaxLayers; m++) begin
      for (int part = 0; part < 2; part++) begin
        labels = sym_labels(spt_qam_e'(qam_sorted[m]), path[(2*m+part)*SymIndexW+:SymIndexW]);
        path_labels[(7-m)*8+part*4+:LabelsPerDim] = labels;
      end
    end
  endfunction

  // positions that carry a coded bit
  function automatic logic [BitPositions-1:0] position_valid(logic [LayerCountW-1:0] layers,
                                                             logic [MaxLayers-1:0][1:0] qam_sorted);
    position_valid = '0;
    for (int m = 0; m < MaxLayers; m++) begin
      for (int part = 0; part < 2; part++) begin
        if (LayerCountW'(m) < layers) begin
          position_valid[(7-m)*8+part*4+:LabelsPerDim] = label_valid(spt_qam_e'(qam_sorted[m]));
        end
      end
    end
  endfunction

  function automatic logic [BitPosW-1:0] first_set(logic [BitPositions-1:0] bits);
    first_set = '0;
    for (int i = BitPositions - 1; i >= 0; i--) begin
      if (bits[i]) first_set = BitPosW'(i);
    end
  endfunction

  function automatic logic [MetricW-1:0] usat_metric(logic [MetricW:0] value);
    usat_metric = value[MetricW] ? MetricMax : value[MetricW-1:0];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */

module spt_tse_pd_child
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_i,
    input spt_tse_op_t op_i,
    input logic signed [ResidualW-1:0] residual_i,
    input spt_layer_const_t lc_i,
    input logic [MetricW-1:0] pd_i,
    input logic [ApriProductW-1:0] product_i[LabelsPerDim],
    input logic [LabelsPerDim-1:0] hard_i,
    output logic out_valid_o,
    output spt_tse_op_t out_op_o,
    output spt_tse_child_t out_child_o,
    output logic [MetricW-1:0] out_dist_o,
    output logic [MetricW-1:0] out_metric_o
);

  localparam int unsigned Magnitudes = PamPoints / 2;

  // square of the odd magnitude 2 m + 1
  function automatic logic [7:0] odd_square(int m);
    odd_square = 8'((2 * m + 1) * (2 * m + 1));
  endfunction

  // signed digits of the odd magnitude 2 m + 1, weight 2^b at bit b
  function automatic logic [4:0] odd_plus(int m);
    unique case (m)
      0: odd_plus = 5'b00001;
      1: odd_plus = 5'b00100;
      2: odd_plus = 5'b00101;
      3: odd_plus = 5'b01000;
      4: odd_plus = 5'b01001;
      5: odd_plus = 5'b01100;
      6: odd_plus = 5'b01101;
      default: odd_plus = 5'b10000;
    endcase
  endfunction

  function automatic logic [4:0] odd_minus(int m);
    odd_minus = (m & 1) != 0 ? 5'b00001 : 5'b00000;
  endfunction

  // stage 3: center, square and cross term, and the penalty of each label pair on the parent
  logic valid_s3;
  logic [ApriProductW-1:0] product_s3[LabelsPerDim];
  logic [LabelsPerDim-1:0] hard_s3;
  logic [ApriProductW-1:0] cost_s3[LabelsPerDim][2];
  logic [PairLowW-1:0] pair_low_s3[LabelPairs];
  logic [PairHighW-1:0] pair_high_s3[LabelPairs];
  spt_tse_op_t op_s3;
  logic signed [ResidualW-1:0] residual_s3;
  spt_layer_const_t lc_s3;
  logic [MetricW-1:0] pd_s3;
  logic signed [ResidualW+CenterScaleW:0] center_full_s3;
  logic signed [CenterW-1:0] center_s3;
  logic signed [SquareW-1:0] square_s3;
  logic signed [CrossW-1:0] cross_s3;
  logic [EnergyTermW-1:0] energy_term_s3[Magnitudes];

  // stage 4: increments of every symbol value, then the child choice
  logic valid_s4;
  spt_tse_op_t op_s4;
  logic signed [CenterW-1:0] center_s4;
  logic signed [SquareW-1:0] square_s4;
  logic signed [CrossW-1:0] cross_s4;
  logic [EnergyTermW-1:0] energy_term_s4[Magnitudes];
  logic [MetricW-1:0] pd_s4;
  logic signed [LinearW-1:0] scaled_s4[PamPoints];
  logic [MetricW-1:0] candidate_s4[PamPoints];
  spt_tse_child_t child_s4;
  logic [SymIndexW-1:0] value_index_s4;
  logic [PairLowW-1:0] pair_low_s4[LabelPairs];
  logic [PairHighW-1:0] pair_high_s4[LabelPairs];
  logic [PenaltyMetricW-1:0] penalized_s4[PamPoints];

  // stage 5: partial distance
  logic valid_s5;
  spt_tse_op_t op_s5;
  spt_tse_child_t child_s5;
  logic [MetricW-1:0] pd_s5;
  logic [MetricW-1:0] increment_s5;
  logic [PenaltyMetricW-1:0] penalized_s5;
  logic [PenaltyMetricW+1:0] metric_full_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s3 <= valid_i;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_i) begin
      op_s3       <= op_i;
      residual_s3 <= residual_i;
      lc_s3       <= lc_i;
      pd_s3       <= pd_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      product_s3 <= product_i;
      hard_s3    <= hard_i;
    end
  end

  // a label costs |a| v when the symbol's label differs from the sign of a
  always_comb begin
    for (int i = 0; i < LabelsPerDim; i++) begin
      cost_s3[i][0] = hard_s3[i] ? product_s3[i] : '0;
      cost_s3[i][1] = hard_s3[i] ? '0 : product_s3[i];
    end
    for (int pair = 0; pair < LabelPairs; pair++) begin
      pair_low_s3[pair] = PairLowW'(pd_s3) + PairLowW'(cost_s3[0][pair%2]) +
          PairLowW'(cost_s3[1][pair/2]);
      pair_high_s3[pair] = PairHighW'(cost_s3[2][pair%2]) + PairHighW'(cost_s3[3][pair/2]);
    end
  end

  assign center_full_s3 = residual_s3 * $signed({1'b0, lc_s3.cs});
  assign center_s3 = CenterW'(center_full_s3 >>> 24);
  assign square_s3 = SquareW'(residual_s3 * residual_s3);
  assign cross_s3 = CrossW'(residual_s3 * $signed({1'b0, lc_s3.rd})) <<< 1;

  // e * s * s + g for each odd magnitude s, shifted copies of e in carry-save form
  always_comb begin
    for (int m = 0; m < Magnitudes; m++) begin
      logic [7:0] square;
      logic [EnergyTermW-1:0] sum;
      logic [EnergyTermW-1:0] carry;
      logic [EnergyTermW-1:0] addend;
      square = odd_square(m);
      sum = EnergyTermW'(lc_s3.g);
      carry = '0;
      for (int b = 0; b < 8; b++) begin
        if (square[b]) begin
          addend = EnergyTermW'(lc_s3.e) << b;
          {sum, carry} = {
            sum ^ carry ^ addend, ((sum & carry) | (sum & addend) | (carry & addend)) << 1
          };
        end
      end
      energy_term_s3[m] = sum + carry;
    end
  end

  // stage 4
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      op_s4          <= op_s3;
      center_s4      <= center_s3;
      square_s4      <= square_s3;
      cross_s4       <= cross_s3;
      pd_s4          <= pd_s3;
      energy_term_s4 <= energy_term_s3;
      pair_low_s4    <= pair_low_s3;
      pair_high_s4   <= pair_high_s3;
    end
  end

  // Every symbol value gets its increment while the child is chosen, so the choice only selects.
  // The sum is kept in carry-save form by hand because synthesis otherwise splits it into a chain
  // of adders. The energy term enters above the rounding shift, which leaves the floor unchanged,
  // and the six free bits below it carry the rounding constant and the +1 of each negation.
  always_comb begin
    for (int j = 0; j < PamPoints; j++) begin
      int magnitude;
      logic [4:0] add_digits;
      logic [4:0] subtract_digits;
      logic [5:0] low_constant;
      logic [LinearW-1:0] sum;
      logic [LinearW-1:0] carry;
      logic [LinearW-1:0] addend;
      magnitude = j < Magnitudes ? Magnitudes - 1 - j : j - Magnitudes;
      add_digits = j < Magnitudes ? odd_plus(magnitude) : odd_minus(magnitude);
      subtract_digits = j < Magnitudes ? odd_minus(magnitude) : odd_plus(magnitude);
      low_constant = 6'd32 + 6'($countones(subtract_digits));
      sum = LinearW'(square_s4);
      carry = {(LinearW - 6)'(energy_term_s4[magnitude]), low_constant};
      for (int b = 0; b < 5; b++) begin
        if (add_digits[b] || subtract_digits[b]) begin
          addend = LinearW'(cross_s4) << b;
          if (subtract_digits[b]) addend = ~addend;
          {sum, carry} = {
            sum ^ carry ^ addend, ((sum & carry) | (sum & addend) | (carry & addend)) << 1
          };
        end
      end
      scaled_s4[j] = sum + carry;
      if (scaled_s4[j][LinearW-1]) begin
        candidate_s4[j] = '0;
      end else if (|scaled_s4[j][LinearW-2:MetricW+6]) begin
        candidate_s4[j] = MetricMax;
      end else begin
        candidate_s4[j] = scaled_s4[j][MetricW+5:6];
      end
    end
  end

  spt_tse_order u_order (
      .fresh_i    (op_s4.fresh),
      .center_i   (center_s4),
      .qam_i      (op_s4.qam),
      .allowed_i  (op_s4.allowed),
      .remaining_i(op_s4.remaining),
      .first_i    (op_s4.first),
      .up_i       (op_s4.up),
      .child_o    (child_s4)
  );

  // candidate j holds symbol value 2 j - 15
  assign value_index_s4 = child_s4.index + SymIndexW'((4'd15 - qam_amax(op_s4.qam)) >> 1);

  // parent distance plus penalty for every child index, picked by the child before its offset to
  // the candidate index is added
  always_comb begin
    for (int j = 0; j < PamPoints; j++) begin
      logic [LabelsPerDim-1:0] labels;
      labels = sym_labels(op_s4.qam, SymIndexW'(j));
      penalized_s4[j] = PenaltyMetricW'(pair_low_s4[labels[1:0]]) +
          PenaltyMetricW'(pair_high_s4[labels[3:2]]);
    end
  end

  // stage 5
  // The returning operation is reset although its valid masks it, because synthesis can merge its
  // context and depth into the context phase logic in a form that a netlist started from X cannot
  // resolve while the pipeline is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s5 <= '0;
    end else if (valid_s4) begin
      op_s5 <= op_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      child_s5     <= child_s4;
      increment_s5 <= candidate_s4[value_index_s4];
      pd_s5        <= pd_s4;
      penalized_s5 <= penalized_s4[child_s4.index];
    end
  end

  // the distance alone ends the zigzag, the penalized metric goes on down the tree
  assign metric_full_s5 = (PenaltyMetricW + 2)'(penalized_s5) + (PenaltyMetricW + 2)'(increment_s5);

  assign out_valid_o = valid_s5;
  assign out_op_o = op_s5;
  assign out_child_o = child_s5;
  assign out_dist_o = usat_metric({1'b0, pd_s5} + {1'b0, increment_s5});
  assign out_metric_o = |metric_full_s5[PenaltyMetricW+1:MetricW] ? MetricMax :
      metric_full_s5[MetricW-1:0];

endmodule

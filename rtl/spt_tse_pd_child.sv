module spt_tse_pd_child
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid_i,
    input spt_tse_op_t op_i,
    input logic signed [CenterW-1:0] center_i,
    input logic signed [SquareW-1:0] square_i,
    input logic signed [CrossW-1:0] cross_i,
    input logic [EnergyTermW-1:0] energy_term_i[PamPoints/2],
    input logic [MetricW-1:0] pd_i,
    input logic [PairLowW-1:0] pair_low_i[LabelPairs],
    input logic [PairHighW-1:0] pair_high_i[LabelPairs],
    output logic out_valid_o,
    output spt_tse_op_t out_op_o,
    output spt_tse_child_t out_child_o,
    output logic [MetricW-1:0] out_dist_o,
    output logic [MetricW-1:0] out_metric_o
);

  localparam int unsigned Magnitudes = PamPoints / 2;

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

  // stage 4: increments of every symbol value, then the child choice
  logic valid_s4;
  spt_tse_op_t op_s4;
  logic signed [CenterW-1:0] center_s4;
  logic signed [SquareW-1:0] square_s4;
  logic signed [CrossW-1:0] cross_s4;
  logic [EnergyTermW-1:0] energy_term_s4[Magnitudes];
  logic [MetricW-1:0] pd_s4;
  logic [LinearW-1:0] scaled_sum_s4[PamPoints];
  logic [LinearW-1:0] scaled_carry_s4[PamPoints];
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
  logic [MetricW:0] dist_full_s5;
  logic [PenaltyMetricW+1:0] metric_full_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  // stage 4, registered in the terms part
  assign valid_s4 = valid_i;
  assign op_s4 = op_i;
  assign center_s4 = center_i;
  assign square_s4 = square_i;
  assign cross_s4 = cross_i;
  assign pd_s4 = pd_i;
  assign energy_term_s4 = energy_term_i;
  assign pair_low_s4 = pair_low_i;
  assign pair_high_s4 = pair_high_i;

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
      scaled_sum_s4[j]   = sum;
      scaled_carry_s4[j] = carry;
    end
  end

  for (genvar j = 0; j < PamPoints; j++) begin : gen_scaled
    spt_tse_pd_add #(
        .Width(LinearW)
    ) u_scaled_add (
        .a_i  (scaled_sum_s4[j]),
        .b_i  (scaled_carry_s4[j]),
        .sum_o(scaled_s4[j])
    );
  end

  always_comb begin
    for (int j = 0; j < PamPoints; j++) begin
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
  spt_tse_pd_add #(
      .Width(PenaltyMetricW + 2)
  ) u_metric_add (
      .a_i  ((PenaltyMetricW + 2)'(penalized_s5)),
      .b_i  ((PenaltyMetricW + 2)'(increment_s5)),
      .sum_o(metric_full_s5)
  );

  spt_tse_pd_add #(
      .Width(MetricW + 1)
  ) u_dist_add (
      .a_i  ({1'b0, pd_s5}),
      .b_i  ({1'b0, increment_s5}),
      .sum_o(dist_full_s5)
  );

  assign out_valid_o = valid_s5;
  assign out_op_o = op_s5;
  assign out_child_o = child_s5;
  assign out_dist_o = usat_metric(dist_full_s5);
  assign out_metric_o = |metric_full_s5[PenaltyMetricW+1:MetricW] ? MetricMax :
      metric_full_s5[MetricW-1:0];

endmodule

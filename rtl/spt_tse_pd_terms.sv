module spt_tse_pd_terms
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic issue_valid_i,
    input spt_tse_op_t issue_op_i,
    input logic signed [SymValueW-1:0] issue_sym_re_i[RowSlots],
    input logic signed [SymValueW-1:0] issue_sym_im_i[RowSlots],
    input spt_tse_row_t row_even_i,
    input spt_tse_row_t row_odd_i,
    input logic [MetricW-1:0] pd_i,
    input spt_apri_level_t apri_i,
    input logic [NvarW-1:0] ctx_nvar_i[NumContexts],
    output logic valid_o,
    output spt_tse_op_t op_o,
    output logic signed [CenterW-1:0] center_o,
    output logic signed [SquareW-1:0] square_o,
    output logic signed [CrossW-1:0] cross_o,
    output logic [EnergyTermW-1:0] energy_term_o[PamPoints/2],
    output logic [MetricW-1:0] pd_o,
    output logic [PairLowW-1:0] pair_low_o[LabelPairs],
    output logic [PairHighW-1:0] pair_high_o[LabelPairs]
);

  localparam int unsigned HalfSlots = 4;
  localparam int unsigned Magnitudes = PamPoints / 2;

  // square of the odd magnitude 2 m + 1
  function automatic logic [7:0] odd_square(int m);
    odd_square = 8'((2 * m + 1) * (2 * m + 1));
  endfunction

  // multiplier of one Rs part as signed shifts by 0, 2 and 3 or 4, the last two sharing one sign
  typedef struct packed {
    logic unit;
    logic unit_negative;
    logic four;
    logic high;
    logic high_sixteen;
    logic negative;
  } shift_digits_t;

  localparam int unsigned DigitRows = HalfSlots * 2 * 3;
  localparam int unsigned TermRows = DigitRows + 1;
  localparam int unsigned NegationCountW = $clog2(DigitRows + 1);

  // The low two bits of the center exponent shift the mantissa ahead of the product, and the rest
  // picks one of five shifts of the product.
  localparam int unsigned CenterFineW = 2;
  localparam int unsigned CenterScaleW = CenterMantW + 2 ** CenterFineW - 1;
  localparam int unsigned CenterGroupW = CenterExpW - CenterFineW;
  localparam int unsigned CenterGroups = 5;
  localparam int unsigned CenterProductW = ResidualW + CenterScaleW + 1;
  localparam int unsigned CenterShift = 24;

  localparam int unsigned MagnitudeW = 4;
  localparam int unsigned ResidualFullW = InterferenceW + 2;

  // Only zero and the odd values up to 15 have a decoding, because the symbols never take others.
  // Zero is then the only even value, and above bit 0 the magnitude of an odd value is its bits
  // inverted by the sign, so the decoding needs no carry.
  function automatic shift_digits_t shift_digits(logic signed [SymValueW-1:0] value, logic negate);
    logic [MagnitudeW-1:1] magnitude;
    logic sign;
    magnitude = value[MagnitudeW-1:1] ^ {(MagnitudeW - 1) {value[SymValueW-1]}};
    sign = value[SymValueW-1] ^ negate;
    shift_digits = '0;
    if (value[0]) begin
      shift_digits.unit = 1'b1;
      shift_digits.unit_negative = sign ^ magnitude[1];
      shift_digits.four = magnitude[2] ^ magnitude[1];
      shift_digits.high = magnitude[3] | (magnitude[2] & magnitude[1]);
      shift_digits.high_sixteen = magnitude[3] & magnitude[2] & magnitude[1];
      shift_digits.negative = sign;
    end
  endfunction

  // a negated shift is inverted here and its +1 comes in through the negation count
  function automatic logic [InterferenceW-1:0] shifted_term(logic [InterferenceW-1:0] operand,
                                                            logic enable, logic negative);
    shifted_term = enable ? (negative ? ~operand : operand) : '0;
  endfunction

  function automatic int reduced_rows(int rows);
    reduced_rows = 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int level_rows(int level);
    level_rows = TermRows;
    for (int i = 0; i < level; i++) begin
      level_rows = reduced_rows(level_rows);
    end
  endfunction

  function automatic int tree_levels();
    tree_levels = 0;
    while (level_rows(
        tree_levels
    ) > 2) begin
      tree_levels++;
    end
  endfunction

  localparam int unsigned TreeLevels = tree_levels();


  // stage 1: each half of the row product summed from signed shifts of the Rs
  logic valid_s1;
  spt_tse_op_t op_s1;
  logic signed [SymValueW-1:0] sym_re_s1[RowSlots];
  logic signed [SymValueW-1:0] sym_im_s1[RowSlots];
  shift_digits_t re_digits_s1[RowSlots];
  shift_digits_t im_digits_s1[RowSlots];
  logic [NegationCountW-1:0] negations_s1[2];
  spt_tse_row_t row_s1;
  logic [TermRows-1:0][InterferenceW-1:0] term_rows_s1[2];
  logic [InterferenceW-1:0] tree_sum_s1[2];
  logic [InterferenceW-1:0] tree_carry_s1[2];
  logic signed [VecW-1:0] target_s1;
  logic [MetricW-1:0] pd_s1;

  // stage 2: the two partial sums, the residual, and the products |a| v of the level's labels
  logic valid_s2;
  logic [ApriMagW-1:0] magnitude_s2[LabelsPerDim];
  logic [LabelsPerDim-1:0] hard_s2;
  logic [NvarW-1:0] nvar_s2;
  logic [ApriProductW-1:0] product_s2[LabelsPerDim];
  spt_tse_op_t op_s2;
  logic [InterferenceW-1:0] tree_sum_s2[2];
  logic [InterferenceW-1:0] tree_carry_s2[2];
  logic signed [InterferenceW-1:0] half_sum_s2[2];
  logic signed [InterferenceW-1:0] low_sum_s2;
  logic signed [InterferenceW-1:0] high_sum_s2;
  logic signed [VecW-1:0] target_s2;
  spt_layer_const_t lc_s2;
  logic [MetricW-1:0] pd_s2;
  logic [ResidualFullW-1:0] residual_terms_s2[3];
  logic [ResidualFullW-1:0] residual_sum_s2;
  logic [ResidualFullW-1:0] residual_carry_s2;
  logic [ResidualFullW-1:0] residual_inverse_s2;
  logic signed [ResidualFullW-1:0] residual_full_s2;
  logic signed [ResidualW-1:0] residual_s2;
  logic [CenterScaleW-1:0] center_scale_s2;

  // stage 3: center, square and cross term, and the penalty of each label pair on the parent
  logic valid_s3;
  logic [ApriProductW-1:0] product_s3[LabelsPerDim];
  logic [LabelsPerDim-1:0] hard_s3;
  logic [ApriProductW-1:0] cost_s3[LabelsPerDim][2];
  logic [PairLowW-1:0] pair_low_s3[LabelPairs];
  logic [PairHighW-1:0] pair_high_s3[LabelPairs];
  spt_tse_op_t op_s3;
  logic signed [ResidualW-1:0] residual_s3;
  logic [RW-1:0] rd_s3;
  logic [MetricW-1:0] e_s3;
  logic [MetricW-1:0] g_s3;
  logic [MetricW-1:0] pd_s3;
  logic [CenterScaleW-1:0] center_scale_s3;
  logic [CenterGroupW-1:0] center_group_s3;
  logic signed [CenterProductW-1:0] center_product_s3;
  logic signed [CenterW-1:0] center_option_s3[CenterGroups];
  logic signed [CenterW-1:0] center_s3;
  logic signed [SquareW-1:0] square_s3;
  logic signed [CrossW-1:0] cross_s3;
  logic [EnergyTermW-1:0] energy_sum_s3[Magnitudes];
  logic [EnergyTermW-1:0] energy_carry_s3[Magnitudes];
  logic [EnergyTermW-1:0] energy_term_s3[Magnitudes];

  // stage 4: the terms registered for the child choice
  logic valid_s4;
  spt_tse_op_t op_s4;
  logic signed [CenterW-1:0] center_s4;
  logic signed [SquareW-1:0] square_s4;
  logic signed [CrossW-1:0] cross_s4;
  logic [EnergyTermW-1:0] energy_term_s4[Magnitudes];
  logic [MetricW-1:0] pd_s4;
  logic [PairLowW-1:0] pair_low_s4[LabelPairs];
  logic [PairHighW-1:0] pair_high_s4[LabelPairs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid_i;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (issue_valid_i) begin
      op_s1     <= issue_op_i;
      sym_re_s1 <= issue_sym_re_i;
      sym_im_s1 <= issue_sym_im_i;
    end
  end

  assign row_s1 = op_s1.layer[0] ? row_odd_i : row_even_i;
  assign pd_s1 = op_s1.depth == '0 ? '0 : pd_i;
  assign target_s1 = op_s1.part ? row_s1.ybar[2*VecW-1:VecW] : row_s1.ybar[VecW-1:0];

  // The symbols are decoded here and not at issue, because the issue path has no room for them, and
  // the shifts and their count settle while the row is read.
  // Each Rs part is paired with its multiplier, the imaginary part negated in the real row.
  always_comb begin
    for (int j = 0; j < RowSlots; j++) begin
      if (op_s1.part) begin
        re_digits_s1[j] = shift_digits(sym_im_s1[j], 1'b0);
        im_digits_s1[j] = shift_digits(sym_re_s1[j], 1'b0);
      end else begin
        re_digits_s1[j] = shift_digits(sym_re_s1[j], 1'b0);
        im_digits_s1[j] = shift_digits(sym_im_s1[j], 1'b1);
      end
    end
  end

  // count of negated shifts
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      negations_s1[half] = '0;
      for (int slot = 0; slot < HalfSlots; slot++) begin
        shift_digits_t [1:0] digits;
        if (half * HalfSlots + slot < RowSlots) begin
          digits[0] = re_digits_s1[half*HalfSlots+slot];
          digits[1] = im_digits_s1[half*HalfSlots+slot];
          for (int part = 0; part < 2; part++) begin
            negations_s1[half] = negations_s1[half] +
                NegationCountW'(digits[part].unit & digits[part].unit_negative) +
                NegationCountW'(digits[part].four & digits[part].negative) +
                NegationCountW'(digits[part].high & digits[part].negative);
          end
        end
      end
    end
  end

  // shifted Rs parts of each half, three rows for each part and one for the negation count
  // The high half has one slot fewer than the low half, and its last six rows stay zero.
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      term_rows_s1[half] = '0;
      for (int slot = 0; slot < HalfSlots; slot++) begin
        logic [1:0][InterferenceW-1:0] operand;
        shift_digits_t [1:0] digits;
        int row;
        if (half * HalfSlots + slot < RowSlots) begin
          operand[0] = InterferenceW'($signed(row_s1.rs[half*HalfSlots+slot][RW-1:0]));
          operand[1] = InterferenceW'($signed(row_s1.rs[half*HalfSlots+slot][2*RW-1:RW]));
          digits[0]  = re_digits_s1[half*HalfSlots+slot];
          digits[1]  = im_digits_s1[half*HalfSlots+slot];
          for (int part = 0; part < 2; part++) begin
            row = (2 * slot + part) * 3;
            term_rows_s1[half][row] =
                shifted_term(operand[part], digits[part].unit, digits[part].unit_negative);
            term_rows_s1[half][row+1] =
                shifted_term(operand[part] << 2, digits[part].four, digits[part].negative);
            term_rows_s1[half][row+2] = shifted_term(
              digits[part].high_sixteen ? operand[part] << 4 : operand[part] << 3,
              digits[part].high,
              digits[part].negative
            );
          end
        end
      end
      term_rows_s1[half][TermRows-1] = InterferenceW'(negations_s1[half]);
    end
  end

  // 3:2 compressor tree of each half
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [TermRows-1:0][InterferenceW-1:0] rows;
      logic [InterferenceW-1:0] a;
      logic [InterferenceW-1:0] b;
      logic [InterferenceW-1:0] c;
      rows = term_rows_s1[half];
      for (int level = 0; level < TreeLevels; level++) begin
        for (int group = 0; group < TermRows / 3; group++) begin
          if (3 * group + 2 < level_rows(level)) begin
            a = rows[3*group];
            b = rows[3*group+1];
            c = rows[3*group+2];
            rows[2*group] = a ^ b ^ c;
            rows[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
          end
        end

        // rows left over from the groups of three move down unchanged
        for (int rest = 0; rest < 2; rest++) begin
          if (3 * (level_rows(level) / 3) + rest < level_rows(level)) begin
            rows[2*(level_rows(level)/3)+rest] = rows[3*(level_rows(level)/3)+rest];
          end
        end
      end
      tree_sum_s1[half]   = rows[0];
      tree_carry_s1[half] = rows[1];
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2         <= op_s1;
      tree_sum_s2   <= tree_sum_s1;
      tree_carry_s2 <= tree_carry_s1;
      target_s2     <= target_s1;
      lc_s2         <= row_s1.lc;
      pd_s2         <= pd_s1;
    end
  end

  // sign and magnitude of each label's a-priori byte, zero for an unflagged element
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int i = 0; i < LabelsPerDim; i++) begin
        magnitude_s2[i] <= apri_magnitude(apri_i[i]);
        hard_s2[i]      <= apri_i[i][LlrW-1];
      end
      nvar_s2 <= ctx_nvar_i[op_s1.ctx];
    end
  end

  always_comb begin
    for (int i = 0; i < LabelsPerDim; i++) begin
      product_s2[i] = ApriProductW'(magnitude_s2[i] * nvar_s2);
    end
  end

  // The row sums end here and not in stage 1, because stage 1 starts at the row read and has no room
  // for a carry-propagate add.
  for (genvar half = 0; half < 2; half++) begin : gen_half_add
    spt_tse_pd_add #(
        .Width(InterferenceW)
    ) u_half_add (
        .a_i  (tree_sum_s2[half]),
        .b_i  (tree_carry_s2[half]),
        .sum_o(half_sum_s2[half])
    );
  end

  assign low_sum_s2 = half_sum_s2[0];
  assign high_sum_s2 = half_sum_s2[1];

  // The residual is formed as ~(~target + low + high), which equals target - low - high and takes
  // one 3:2 row and one add with no carry-in.
  assign residual_terms_s2[0] = ~ResidualFullW'(target_s2);
  assign residual_terms_s2[1] = ResidualFullW'(low_sum_s2);
  assign residual_terms_s2[2] = ResidualFullW'(high_sum_s2);
  assign residual_sum_s2 = residual_terms_s2[0] ^ residual_terms_s2[1] ^ residual_terms_s2[2];
  assign residual_carry_s2 = ((residual_terms_s2[0] & residual_terms_s2[1]) |
      (residual_terms_s2[0] & residual_terms_s2[2]) |
      (residual_terms_s2[1] & residual_terms_s2[2])) << 1;

  spt_tse_pd_add #(
      .Width(ResidualFullW)
  ) u_residual_add (
      .a_i  (residual_sum_s2),
      .b_i  (residual_carry_s2),
      .sum_o(residual_inverse_s2)
  );

  assign residual_full_s2 = ~residual_inverse_s2;

  always_comb begin
    if (residual_full_s2 > ResidualFullW'(2 ** (ResidualW - 1) - 1)) begin
      residual_s2 = {1'b0, {(ResidualW - 1) {1'b1}}};
    end else if (residual_full_s2 < -ResidualFullW'(2 ** (ResidualW - 1))) begin
      residual_s2 = {1'b1, {(ResidualW - 1) {1'b0}}};
    end else begin
      residual_s2 = ResidualW'(residual_full_s2);
    end
  end

  assign center_scale_s2 = CenterScaleW'(lc_s2.csm) << lc_s2.csx[CenterFineW-1:0];

  // stage 3
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      op_s3           <= op_s2;
      residual_s3     <= residual_s2;
      rd_s3           <= lc_s2.rd;
      e_s3            <= lc_s2.e;
      g_s3            <= lc_s2.g;
      pd_s3           <= pd_s2;
      center_scale_s3 <= center_scale_s2;
      center_group_s3 <= lc_s2.csx[CenterExpW-1:CenterFineW];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      product_s3 <= product_s2;
      hard_s3    <= hard_s2;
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

  // center (b csm) >>> (24 - csx), saturated for each product shift before the shift is picked
  assign center_product_s3 = residual_s3 * $signed({1'b0, center_scale_s3});

  always_comb begin
    for (int group = 0; group < CenterGroups; group++) begin
      logic signed [CenterProductW-1:0] shifted;
      logic [CenterProductW-CenterW:0] high;
      shifted = center_product_s3 >>> (CenterShift - (2 ** CenterFineW) * group);
      high = shifted[CenterProductW-1:CenterW-1];
      if (&high || ~|high) begin
        center_option_s3[group] = shifted[CenterW-1:0];
      end else begin
        center_option_s3[group] = {
          high[CenterProductW-CenterW], {(CenterW - 1) {~high[CenterProductW-CenterW]}}
        };
      end
    end
  end

  always_comb begin
    center_s3 = center_option_s3[CenterGroups-1];
    for (int group = 0; group < CenterGroups - 1; group++) begin
      if (center_group_s3 == CenterGroupW'(group)) center_s3 = center_option_s3[group];
    end
  end

  assign square_s3 = SquareW'(residual_s3 * residual_s3);
  assign cross_s3  = CrossW'(residual_s3 * $signed({1'b0, rd_s3})) <<< 1;

  // e * s * s + g for each odd magnitude s, shifted copies of e in carry-save form
  always_comb begin
    for (int m = 0; m < Magnitudes; m++) begin
      logic [7:0] square;
      logic [EnergyTermW-1:0] sum;
      logic [EnergyTermW-1:0] carry;
      logic [EnergyTermW-1:0] addend;
      square = odd_square(m);
      sum = EnergyTermW'(g_s3);
      carry = '0;
      for (int b = 0; b < 8; b++) begin
        if (square[b]) begin
          addend = EnergyTermW'(e_s3) << b;
          {sum, carry} = {
            sum ^ carry ^ addend, ((sum & carry) | (sum & addend) | (carry & addend)) << 1
          };
        end
      end
      energy_sum_s3[m]   = sum;
      energy_carry_s3[m] = carry;
    end
  end

  for (genvar m = 0; m < Magnitudes; m++) begin : gen_energy
    spt_tse_pd_add #(
        .Width (EnergyTermW),
        .Sparse(1'b1)
    ) u_energy_add (
        .a_i  (energy_sum_s3[m]),
        .b_i  (energy_carry_s3[m]),
        .sum_o(energy_term_s3[m])
    );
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

  assign valid_o = valid_s4;
  assign op_o = op_s4;
  assign center_o = center_s4;
  assign square_o = square_s4;
  assign cross_o = cross_s4;
  assign energy_term_o = energy_term_s4;
  assign pd_o = pd_s4;
  assign pair_low_o = pair_low_s4;
  assign pair_high_o = pair_high_s4;

endmodule

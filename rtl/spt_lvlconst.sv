module spt_lvlconst
  import spt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid_i,
    input  logic                         in_diag_i,
    input  spt_cplx24_t                  in_r_i,
    input  spt_qam_e                     in_qam_i,
    input  logic             [NvarW-1:0] in_sigma2_i,
    input  logic             [      7:0] in_user_i,
    output logic                         out_valid_o,
    output logic             [      7:0] out_user_o,
    output spt_cplx24_t                  out_rs_o,
    output spt_layer_const_t             out_const_o
);

  localparam int unsigned ScaleW = 16;
  localparam int unsigned ProductW = RW + ScaleW + 1;
  localparam int unsigned RoundedW = ProductW - 16;
  localparam int unsigned WeightedW = NvarW + ScaleW;
  localparam int unsigned Sc2W = WeightedW - 14;
  localparam int unsigned AmaxSqW = 8;
  localparam int unsigned RdSqW = 2 * RW;
  localparam int unsigned EnergyW = RdSqW - 6 + 1;
  localparam int unsigned GainW = Sc2W + AmaxSqW;
  localparam int unsigned DivStages = (CenterMantW + 1) / 2;
  localparam int unsigned DivW = MetricW + 2;
  localparam int unsigned QuotW = 2 * DivStages;
  localparam int unsigned RdLenW = $clog2(RW + 1);
  localparam int unsigned ELenW = $clog2(MetricW + 1);
  localparam int unsigned ExpSumW = ELenW + 2;
  localparam int unsigned ExpMax = 17;
  localparam int unsigned ScaleShift = 26;
  localparam int unsigned DividendShift = ScaleShift - QuotW;
  localparam logic [CenterMantW-1:0] CsmMax = '1;

  typedef struct packed {
    logic               diag;
    logic [7:0]         user;
    spt_cplx24_t        rs;
    logic [RW-1:0]      rd;
    logic [MetricW-1:0] e;
    logic [MetricW-1:0] g;
  } entry_t;

  typedef struct packed {
    entry_t            entry;
    logic [RdLenW-1:0] rd_len;
  } carry_t;

  typedef struct packed {
    entry_t                entry;
    logic [CenterExpW-1:0] csx;
    logic                  sat;
  } div_carry_t;

  function automatic logic signed [RW-1:0] sat24(input logic signed [RoundedW-1:0] value);
    if (value > RoundedW'(signed'(2 ** (RW - 1) - 1))) begin
      sat24 = {1'b0, {(RW - 1) {1'b1}}};
    end else if (value < -RoundedW'(signed'(2 ** (RW - 1)))) begin
      sat24 = {1'b1, {(RW - 1) {1'b0}}};
    end else begin
      sat24 = value[RW-1:0];
    end
  endfunction

  function automatic logic [ELenW-1:0] bit_length(input logic [MetricW-1:0] value);
    bit_length = '0;
    for (int i = 0; i < MetricW; i++) begin
      if (value[i]) bit_length = ELenW'(i + 1);
    end
  endfunction

  function automatic logic [RW-1:0] usat24(input logic signed [RoundedW-1:0] value);
    usat24 = value[RoundedW-1] ? '0 : value[RW-1:0];
  endfunction

  // s0 input register
  logic                      valid_s0;
  logic                      diag_s0;
  spt_cplx24_t               r_s0;
  logic        [ ScaleW-1:0] scale_s0;
  logic        [ ScaleW-1:0] energy_s0;
  logic        [AmaxSqW-1:0] amax_sq_s0;
  logic        [  NvarW-1:0] sigma2_s0;
  logic        [        7:0] user_s0;
  logic        [        3:0] amax_in;

  assign amax_in = qam_amax(in_qam_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      diag_s0    <= in_diag_i;
      r_s0       <= in_r_i;
      scale_s0   <= qam_scale(in_qam_i);
      energy_s0  <= qam_energy(in_qam_i);
      amax_sq_s0 <= AmaxSqW'(amax_in) * AmaxSqW'(amax_in);
      sigma2_s0  <= in_sigma2_i;
      user_s0    <= in_user_i;
    end
  end

  // s1 scale products
  logic                        valid_s1;
  logic                        diag_s1;
  logic signed [ ProductW-1:0] prod_re_s1;
  logic signed [ ProductW-1:0] prod_im_s1;
  logic        [WeightedW-1:0] weighted_s1;
  logic        [  AmaxSqW-1:0] amax_sq_s1;
  logic        [          7:0] user_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      diag_s1     <= diag_s0;
      prod_re_s1  <= ProductW'(r_s0.re) * ProductW'(signed'({1'b0, scale_s0}));
      prod_im_s1  <= ProductW'(r_s0.im) * ProductW'(signed'({1'b0, scale_s0}));
      weighted_s1 <= WeightedW'(sigma2_s0) * WeightedW'(energy_s0);
      amax_sq_s1  <= amax_sq_s0;
      user_s1     <= user_s0;
    end
  end

  // s2 rounding of rs, rd and sc2
  logic signed [RoundedW-1:0] round_re;
  logic signed [RoundedW-1:0] round_im;

  assign round_re = RoundedW'((prod_re_s1 + ProductW'(2 ** 15)) >>> 16);
  assign round_im = RoundedW'((prod_im_s1 + ProductW'(2 ** 15)) >>> 16);

  logic                      valid_s2;
  logic                      diag_s2;
  spt_cplx24_t               rs_s2;
  logic        [     RW-1:0] rd_s2;
  logic        [   Sc2W-1:0] sc2_s2;
  logic        [AmaxSqW-1:0] amax_sq_s2;
  logic        [        7:0] user_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      diag_s2    <= diag_s1;
      rs_s2.re   <= sat24(round_re);
      rs_s2.im   <= sat24(round_im);
      rd_s2      <= usat24(round_re);
      sc2_s2     <= Sc2W'((weighted_s1 + WeightedW'(2 ** 13)) >> 14);
      amax_sq_s2 <= amax_sq_s1;
      user_s2    <= user_s1;
    end
  end

  // s3 rd squared and g
  logic [GainW-1:0] gain;

  assign gain = GainW'(sc2_s2) * GainW'(amax_sq_s2);

  logic                      valid_s3;
  logic                      diag_s3;
  spt_cplx24_t               rs_s3;
  logic        [     RW-1:0] rd_s3;
  logic        [  RdSqW-1:0] rd_sq_s3;
  logic        [   Sc2W-1:0] sc2_s3;
  logic        [MetricW-1:0] g_s3;
  logic        [        7:0] user_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      diag_s3  <= diag_s2;
      rs_s3    <= rs_s2;
      rd_s3    <= rd_s2;
      rd_sq_s3 <= RdSqW'(rd_s2) * RdSqW'(rd_s2);
      sc2_s3   <= sc2_s2;
      g_s3     <= (gain[GainW-1:MetricW] != '0) ? '1 : gain[MetricW-1:0];
      user_s3  <= user_s2;
    end
  end

  // s4 e = max(0, rnd(rd^2, 6) - sc2)
  logic        [EnergyW-1:0] rd_sq_round;
  logic signed [  EnergyW:0] energy_diff;

  assign rd_sq_round = EnergyW'((RdSqW + 1)'(rd_sq_s3) + (RdSqW + 1)'(32) >> 6);
  assign energy_diff = signed'({1'b0, rd_sq_round}) - signed'((EnergyW + 1)'(sc2_s3));

  logic   valid_s4;
  carry_t carry_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      carry_s4.entry.diag <= diag_s3;
      carry_s4.entry.user <= user_s3;
      carry_s4.entry.rs   <= rs_s3;
      carry_s4.entry.rd   <= rd_s3;
      carry_s4.entry.g    <= g_s3;
      carry_s4.rd_len     <= RdLenW'(bit_length(MetricW'(rd_s3)));
      if (energy_diff[EnergyW]) begin
        carry_s4.entry.e <= '0;
      end else if (energy_diff[EnergyW-1:MetricW] != '0) begin
        carry_s4.entry.e <= '1;
      end else begin
        carry_s4.entry.e <= energy_diff[MetricW-1:0];
      end
    end
  end

  // s5 leading one of e
  logic               valid_s5;
  carry_t             carry_s5;
  logic   [ELenW-1:0] e_len_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carry_s5 <= carry_s4;
      e_len_s5 <= bit_length(carry_s4.entry.e);
    end
  end

  // s6 exponent
  // With rd and e aligned at their leading ones, bitlen(rd * 2^26 / e) is rd_len - e_len + 26, plus
  // one when the aligned rd is not below the aligned e.
  logic        [MetricW-1:0] rd_aligned;
  logic        [MetricW-1:0] e_aligned;
  logic signed [ExpSumW-1:0] exponent;

  assign rd_aligned = {carry_s5.entry.rd, (MetricW - RW)'(0)} << (RdLenW'(RW) - carry_s5.rd_len);
  assign e_aligned = carry_s5.entry.e << (ELenW'(MetricW) - e_len_s5);
  assign exponent = signed'(ExpSumW'(carry_s5.rd_len)) - signed'(ExpSumW'(e_len_s5)) +
      signed'(ExpSumW'(ScaleShift - CenterMantW)) + signed'(ExpSumW'(rd_aligned >= e_aligned));

  logic saturate;

  assign saturate = (carry_s5.entry.e == '0) || (exponent > signed'(ExpSumW'(ExpMax)));

  logic       valid_s6;
  div_carry_t carry_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      carry_s6.entry <= carry_s5.entry;
      carry_s6.sat   <= saturate;
      if (saturate) begin
        carry_s6.csx <= CenterExpW'(ExpMax);
      end else if (exponent <= signed'(ExpSumW'(0)) || carry_s5.entry.rd == '0) begin
        carry_s6.csx <= '0;
      end else begin
        carry_s6.csx <= CenterExpW'(exponent);
      end
    end
  end

  // s7 divider set-up
  // The mantissa is rd * 2^(6 - csx) * 2^20 / e. The shift moves onto e when it would drop
  // bits of rd, and the dividend then stays below half the divisor unless the scale saturates.
  logic [DivW-1:0] dividend;
  logic [DivW-1:0] divisor;

  always_comb begin
    if (carry_s6.csx <= CenterExpW'(DividendShift)) begin
      dividend = DivW'(carry_s6.entry.rd) << (CenterExpW'(DividendShift) - carry_s6.csx);
      divisor  = DivW'(carry_s6.entry.e);
    end else begin
      dividend = DivW'(carry_s6.entry.rd);
      divisor  = DivW'(carry_s6.entry.e) << (carry_s6.csx - CenterExpW'(DividendShift));
    end
  end

  logic                   div_valid_q[DivStages+1];
  div_carry_t             div_carry_q[DivStages+1];
  logic       [ DivW-1:0] div_rem_q  [DivStages+1];
  logic       [ DivW-1:0] div_e1_q   [DivStages+1];
  logic       [ DivW-1:0] div_e3_q   [DivStages+1];
  logic       [QuotW-1:0] div_quot_q [DivStages+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q[0] <= 1'b0;
    end else begin
      div_valid_q[0] <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      div_carry_q[0] <= carry_s6;
      div_rem_q[0]   <= dividend;
      div_e1_q[0]    <= divisor;
      div_e3_q[0]    <= divisor + {divisor[DivW-2:0], 1'b0};
      div_quot_q[0]  <= '0;
    end
  end

  // radix-4 restoring division, two quotient bits a stage
  for (genvar stage = 0; stage < DivStages; stage++) begin : gen_div
    logic [DivW-1:0] shifted;
    logic [DivW-1:0] e2;
    logic [     1:0] digit;
    logic [DivW-1:0] remainder;

    assign shifted = {div_rem_q[stage][DivW-3:0], 2'b00};
    assign e2      = {div_e1_q[stage][DivW-2:0], 1'b0};

    always_comb begin
      if (shifted >= div_e3_q[stage]) begin
        digit     = 2'd3;
        remainder = shifted - div_e3_q[stage];
      end else if (shifted >= e2) begin
        digit     = 2'd2;
        remainder = shifted - e2;
      end else if (shifted >= div_e1_q[stage]) begin
        digit     = 2'd1;
        remainder = shifted - div_e1_q[stage];
      end else begin
        digit     = 2'd0;
        remainder = shifted;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        div_valid_q[stage+1] <= 1'b0;
      end else begin
        div_valid_q[stage+1] <= div_valid_q[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (div_valid_q[stage]) begin
        div_carry_q[stage+1] <= div_carry_q[stage];
        div_rem_q[stage+1]   <= remainder;
        div_e1_q[stage+1]    <= div_e1_q[stage];
        div_e3_q[stage+1]    <= div_e3_q[stage];
        div_quot_q[stage+1]  <= {div_quot_q[stage][QuotW-3:0], digit};
      end
    end
  end

  // output register
  logic             [7:0] out_user_q;
  spt_cplx24_t            out_rs_q;
  spt_layer_const_t       out_const_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= div_valid_q[DivStages];
    end
  end

  always_ff @(posedge clk) begin
    if (div_valid_q[DivStages]) begin
      out_user_q <= div_carry_q[DivStages].entry.user;
      if (div_carry_q[DivStages].entry.diag) begin
        out_rs_q       <= '0;
        out_const_q.rd <= div_carry_q[DivStages].entry.rd;
        out_const_q.e  <= div_carry_q[DivStages].entry.e;
        out_const_q.g  <= div_carry_q[DivStages].entry.g;
        if (div_carry_q[DivStages].sat) begin
          out_const_q.csm <= CsmMax;
        end else begin
          out_const_q.csm <= div_quot_q[DivStages][CenterMantW-1:0];
        end
        out_const_q.csx <= div_carry_q[DivStages].csx;
      end else begin
        out_rs_q    <= div_carry_q[DivStages].entry.rs;
        out_const_q <= '0;
      end
    end
  end

  assign out_user_o  = out_user_q;
  assign out_rs_o    = out_rs_q;
  assign out_const_o = out_const_q;

endmodule

module spt_desc_recip
  import spt_pkg::*;
#(
    // the quotient reaches 2^17 when v is a power of two, so it needs one bit more than 17
    localparam int unsigned QuotientW = 18,
    localparam int unsigned RootW = (NvarW + 8) / 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start_i,
    input  logic [    NvarW-1:0] nvar_i,
    output logic                 done_o,
    output logic [   SigmaW-1:0] sigma_o,
    output logic [QuotientW-1:0] inv_mant_o,
    output logic [InvShiftW-1:0] inv_shift_o
);

  localparam int unsigned RadicandW = 2 * RootW;
  localparam int unsigned RootRemW = RootW + 2;
  localparam int unsigned Steps = QuotientW > RootW ? QuotientW : RootW;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned ShiftW = $clog2(NvarW + 1);

  // long division of 2^(NvarW+16) by the normalized variance starts from this partial remainder
  localparam logic [NvarW-1:0] DivStart = NvarW'(1) << (NvarW + 16 - QuotientW);

  typedef enum logic [1:0] {
    RecipIdle,
    RecipPrepare,
    RecipIterate
  } recip_state_e;

  recip_state_e                 state_q;
  logic         [    StepW-1:0] step_q;
  logic                         done_q;
  logic         [    NvarW-1:0] nvar_q;
  logic         [InvShiftW-1:0] length_q;
  logic         [    NvarW-1:0] divisor_q;
  logic         [    NvarW-1:0] div_rem_q;
  logic         [QuotientW-1:0] quotient_q;
  logic         [RadicandW-1:0] radicand_q;
  logic         [ RootRemW-1:0] root_rem_q;
  logic         [    RootW-1:0] root_q;

  logic         [InvShiftW-1:0] nvar_length;
  logic         [   ShiftW-1:0] norm_shift;
  logic         [      NvarW:0] div_shifted;
  logic         [    NvarW-1:0] div_diff;
  logic                         div_take;
  logic         [ RootRemW+1:0] root_shifted;
  logic         [ RootRemW+1:0] root_trial;
  logic         [ RootRemW-1:0] root_diff;
  logic                         root_take;
  logic                         last_step;

  // bit length of the variance
  always_comb begin
    nvar_length = '0;
    for (int unsigned index = 0; index < NvarW; index++) begin
      if (nvar_q[index]) begin
        nvar_length = InvShiftW'(index + 1);
      end
    end
    norm_shift = ShiftW'(NvarW) - ShiftW'(nvar_length);
  end

  // one quotient bit and one root bit a step
  always_comb begin
    div_shifted = {div_rem_q, 1'b0};
    div_diff = div_shifted[NvarW-1:0] - divisor_q;
    div_take = div_shifted >= {1'b0, divisor_q};

    root_shifted = {root_rem_q, radicand_q[RadicandW-1-:2]};
    root_trial = (RootRemW + 2)'({root_q, 2'b01});
    root_diff = root_shifted[RootRemW-1:0] - root_trial[RootRemW-1:0];
    root_take = root_shifted >= root_trial;

    last_step = step_q == StepW'(Steps - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RecipIdle;
      step_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        RecipIdle: begin
          if (start_i) begin
            state_q <= RecipPrepare;
          end
        end
        RecipPrepare: begin
          step_q  <= '0;
          state_q <= RecipIterate;
        end
        default: begin
          step_q <= step_q + 1'b1;
          if (last_step) begin
            done_q  <= 1'b1;
            state_q <= RecipIdle;
          end
        end
      endcase
    end
  end

  // operand capture
  always_ff @(posedge clk) begin
    if (state_q == RecipIdle && start_i) begin
      nvar_q <= nvar_i;
    end
  end

  // normalize and iterate
  always_ff @(posedge clk) begin
    if (state_q == RecipPrepare) begin
      length_q   <= nvar_length;
      divisor_q  <= nvar_q << norm_shift;
      div_rem_q  <= DivStart;
      quotient_q <= '0;
      radicand_q <= RadicandW'({nvar_q, 8'd0});
      root_rem_q <= '0;
      root_q     <= '0;
    end else if (state_q == RecipIterate) begin
      div_rem_q  <= div_take ? div_diff : div_shifted[NvarW-1:0];
      quotient_q <= {quotient_q[QuotientW-2:0], div_take};
      radicand_q <= radicand_q << 2;
      root_rem_q <= root_take ? root_diff : root_shifted[RootRemW-1:0];
      root_q     <= {root_q[RootW-2:0], root_take};
    end
  end

  assign done_o      = done_q;
  assign sigma_o     = SigmaW'(root_q);
  assign inv_mant_o  = quotient_q;
  assign inv_shift_o = length_q;

endmodule

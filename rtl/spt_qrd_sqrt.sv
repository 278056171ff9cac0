module spt_qrd_sqrt
  import spt_qrd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start_i,
    input  logic [ NormW-1:0] norm_i,
    output logic              root_valid_o,
    output logic [ RootW-1:0] root_o,
    output logic              done_o,
    output logic [  InvW-1:0] inv_o,
    output logic [ShiftW-1:0] shift_o
);

  // radix-8 square root, six radicand bits an iteration
  localparam int unsigned SqrtIters = NormW / 6;
  localparam int unsigned SqrtRemW = RootW + 2;
  localparam int unsigned SqrtXW = SqrtRemW + 6;
  // radix-16 division of 2^45 by the root normalized to [2^27, 2^28)
  localparam int unsigned DivIters = 5;
  localparam int unsigned DivW = RootNormW + 4;
  localparam int unsigned DivRemW = RootNormW;
  localparam int unsigned QuotW = 4 * DivIters;
  localparam int unsigned IterW = 4;

  typedef enum logic [2:0] {
    StIdle,
    StSqrt,
    StNormalize,
    StMultiples,
    StDivide
  } state_e;

  state_e                 state_q;
  logic   [    IterW-1:0] iter_q;
  logic   [    NormW-1:0] radicand_q;
  logic   [ SqrtRemW-1:0] sqrt_rem_q;
  logic   [    RootW-1:0] root_q;
  logic   [   ShiftW-1:0] bitlen_q;
  logic   [RootNormW-1:0] divisor_q;
  logic   [     DivW-1:0] multiple_q   [16];
  logic   [  DivRemW-1:0] div_rem_q;
  logic   [     InvW-1:0] quot_q;
  logic                   root_valid_q;
  logic                   done_q;

  // Square-root digit selection. Every candidate remainder is formed, and the digit is the largest
  // one whose remainder is not negative, so that no subtraction follows the selection.
  logic   [   SqrtXW-1:0] sqrt_x;
  logic   [     SqrtXW:0] sqrt_diff    [ 8];
  logic   [          2:0] sqrt_digit;
  logic   [ SqrtRemW-1:0] sqrt_rem;

  always_comb begin
    sqrt_x = {sqrt_rem_q, radicand_q[NormW-1-:6]};
    sqrt_digit = '0;
    sqrt_diff[0] = {1'b0, sqrt_x};
    for (int digit = 1; digit < 8; digit++) begin
      sqrt_diff[digit] = {1'b0, sqrt_x} - ((SqrtXW + 1)'(digit) * (SqrtXW + 1)'(root_q) << 4) -
          (SqrtXW + 1)'(digit * digit);
      if (!sqrt_diff[digit][SqrtXW]) begin
        sqrt_digit = 3'(digit);
      end
    end
    sqrt_rem = sqrt_diff[sqrt_digit][SqrtRemW-1:0];
  end

  // The first iteration runs in the start cycle, where the root and the remainder are zero. It is
  // a table on the top six norm bits, so the start decision does not reach the digit selection.
  logic [5:0] first_x;
  logic [2:0] first_digit;

  always_comb begin
    first_x = norm_i[NormW-1-:6];
    first_digit = '0;
    for (int digit = 1; digit < 8; digit++) begin
      if (first_x >= 6'(digit * digit)) begin
        first_digit = 3'(digit);
      end
    end
  end

  // bit length of the root and its normalized form
  logic [ShiftW-1:0] root_bitlen;

  always_comb begin
    root_bitlen = '0;
    for (int bit_index = 0; bit_index < RootW; bit_index++) begin
      if (root_q[bit_index]) begin
        root_bitlen = ShiftW'(bit_index + 1);
      end
    end
  end

  // division digit selection, in the same way
  logic [   DivW-1:0] div_x;
  logic [     DivW:0] div_diff  [16];
  logic [        3:0] div_digit;
  logic [DivRemW-1:0] div_rem;

  always_comb begin
    div_x       = {div_rem_q, 4'b0000};
    div_digit   = '0;
    div_diff[0] = {1'b0, div_x};
    for (int digit = 1; digit < 16; digit++) begin
      div_diff[digit] = {1'b0, div_x} - {1'b0, multiple_q[digit]};
      if (!div_diff[digit][DivW]) begin
        div_digit = 4'(digit);
      end
    end
    div_rem = div_diff[div_digit][DivRemW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= StIdle;
      iter_q       <= '0;
      root_valid_q <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      root_valid_q <= 1'b0;
      done_q       <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StSqrt;
            iter_q  <= IterW'(1);
          end
        end
        StSqrt: begin
          iter_q <= iter_q + IterW'(1);
          if (iter_q == IterW'(SqrtIters - 1)) begin
            state_q      <= StNormalize;
            root_valid_q <= 1'b1;
          end
        end
        StNormalize: begin
          state_q <= StMultiples;
        end
        StMultiples: begin
          state_q <= StDivide;
          iter_q  <= '0;
        end
        StDivide: begin
          iter_q <= iter_q + IterW'(1);
          if (iter_q == IterW'(DivIters - 1)) begin
            state_q <= StIdle;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      // loaded in every idle cycle, so that the late start decision only moves the state
      StIdle: begin
        radicand_q <= {norm_i[NormW-7:0], 6'b000000};
        sqrt_rem_q <= SqrtRemW'(first_x - 6'(first_digit * first_digit));
        root_q     <= RootW'(first_digit);
      end
      StSqrt: begin
        radicand_q <= {radicand_q[NormW-7:0], 6'b000000};
        sqrt_rem_q <= sqrt_rem;
        root_q     <= {root_q[RootW-4:0], sqrt_digit};
      end
      StNormalize: begin
        bitlen_q  <= root_bitlen;
        divisor_q <= RootNormW'({1'b0, root_q} << (ShiftW'(RootNormW) - root_bitlen));
      end
      StMultiples: begin
        for (int digit = 0; digit < 16; digit++) begin
          multiple_q[digit] <= DivW'(digit) * DivW'(divisor_q);
        end
        div_rem_q <= DivRemW'(1) << (2 * RootNormW - 11 - QuotW);
        quot_q    <= '0;
      end
      StDivide: begin
        div_rem_q <= div_rem;
        quot_q    <= {quot_q[InvW-5:0], div_digit};
      end
      default: ;
    endcase
  end

  assign root_valid_o = root_valid_q;
  assign root_o       = root_q;
  assign done_o       = done_q;
  assign inv_o        = quot_q;
  assign shift_o      = bitlen_q + ShiftW'(2);

endmodule

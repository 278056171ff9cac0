module spt_qrd_sqrt_checker
  import spt_qrd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              start_i,
    input logic [ NormW-1:0] norm_i,
    input logic              root_valid_o,
    input logic [ RootW-1:0] root_o,
    input logic              done_o,
    input logic [  InvW-1:0] inv_o,
    input logic [ShiftW-1:0] shift_o,
    input logic [       2:0] state_q
);

  logic [NormW-1:0] norm_q;

  always_ff @(posedge clk) begin
    if (start_i) norm_q <= norm_i;
  end

  // one operation at a time, never on a zero norm
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> norm_i != '0);

  // the root is exact: r^2 <= norm < (r + 1)^2
  assert property (@(posedge clk) disable iff (!rst_n)
      root_valid_o |-> (NormW + 1)'(root_o) * (NormW + 1)'(root_o) <= (NormW + 1)'(norm_q) &&
      (NormW + 1)'(norm_q) < (NormW + 1)'(root_o + 1) * (NormW + 1)'(root_o + 1));

  // the reciprocal is exact: inv = floor(2^(t+17) / r) with t = shift - 2
  assert property (@(posedge clk) disable iff (!rst_n)
      done_o |-> 64'(inv_o) * 64'(root_o) <= 64'(1) << (shift_o + 15) &&
      64'(inv_o + 1) * 64'(root_o) > 64'(1) << (shift_o + 15));
  assert property (@(posedge clk) disable iff (!rst_n)
      done_o |-> root_o >> (shift_o - 2) == '0 && root_o >> (shift_o - 3) == RootW'(1));

endmodule

bind spt_qrd_sqrt spt_qrd_sqrt_checker u_spt_qrd_sqrt_checker (.*);

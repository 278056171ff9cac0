module spt_lvlconst_checker
  import spt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid_i,
    input logic                   in_diag_i,
    input logic             [7:0] in_user_i,
    input logic                   out_valid_o,
    input logic             [7:0] out_user_o,
    input spt_cplx24_t            out_rs_o,
    input spt_layer_const_t       out_const_o
);

  localparam int unsigned Latency = 19;
  localparam logic [CenterMantW-1:0] CsmMax = '1;
  localparam logic [CenterExpW-1:0] CsxMax = CenterExpW'(17);

  // history is checked once it reaches back past the reset
  logic [4:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else if (warm_q != 5'(Latency)) begin
      warm_q <= warm_q + 5'd1;
    end
  end

  // fixed latency, entries in order
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q == 5'(Latency) |-> out_valid_o == $past(
      in_valid_i, Latency
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_user_o == $past(
      in_user_i, Latency
  ));

  // a diagonal returns constants only, an off-diagonal entry returns rs only
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && $past(
      in_diag_i, Latency
  ) |-> out_rs_o == '0);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !$past(
      in_diag_i, Latency
  ) |-> out_const_o == '0);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && $past(
      in_diag_i, Latency
  ) && out_const_o.e == '0 |-> out_const_o.csm == CsmMax && out_const_o.csx == CsxMax);

  // a nonzero exponent leaves a mantissa of exactly 19 bits
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && $past(
      in_diag_i, Latency
  ) |-> out_const_o.csx <= CsxMax);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && $past(
      in_diag_i, Latency
  ) && out_const_o.csx != '0 |-> out_const_o.csm[CenterMantW-1]);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> !$isunknown(
      out_rs_o
  ) && !$isunknown(
      out_const_o
  ));

endmodule

bind spt_lvlconst spt_lvlconst_checker u_spt_lvlconst_checker (.*);

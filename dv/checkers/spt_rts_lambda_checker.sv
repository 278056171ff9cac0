module spt_rts_lambda_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
#(
    parameter int unsigned RamGroups = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ram_ren,
    input logic [ContextW-1:0] ram_raddr,
    input logic                ram_ren_b  [RamGroups],
    input logic [ContextW-1:0] ram_raddr_b[RamGroups],
    input logic [ContextW-1:0] ram_ctx_q  [RamGroups],
    input logic                ram_wen    [RamGroups],
    input logic [ContextW-1:0] ram_waddr  [RamGroups]
);

  // no read of a row in the cycle it is written
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren_b[0] && ram_wen[0] |-> ram_raddr_b[0] != ram_waddr[0]);

  // the macro groups see one request
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren |=> ram_ren_b[0] && ram_raddr_b[0] == $past(
      ram_raddr
  ));

  assert property (@(posedge clk) disable iff (!rst_n) !ram_ren |=> !ram_ren_b[0]);

  for (genvar group = 0; group < RamGroups; group++) begin : gen_group
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_ctx_q[group] == ram_ctx_q[0] && ram_ren_b[group] == ram_ren_b[0] &&
        ram_raddr_b[group] == ram_raddr_b[0] && ram_wen[group] == ram_wen[0] &&
        ram_waddr[group] == ram_waddr[0]);
  end

endmodule

bind spt_rts_lambda spt_rts_lambda_checker #(.RamGroups(RamGroups)) u_spt_rts_lambda_checker (.*);

module spt_qrd_seq_checker
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start_i,
    input logic                   done_o,
    input logic [            2:0] state_q,
    input logic                   issue_valid_q,
    input logic                   issue_qpass_q,
    input logic [LayerCountW-1:0] dots_pending_q,
    input logic [LayerCountW-1:0] layers_q,
    input logic [  MaxLayers-1:0] remaining_q,
    input logic                   dot_valid_i,
    input logic                   norm_valid_i,
    input logic                   qcol_valid_i,
    input logic                   sqrt_start_o
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StWaitInv = 3'd2;
  localparam logic [2:0] StQpass = 3'd3;
  localparam logic [2:0] StDot = 3'd4;
  localparam logic [2:0] StPick = 3'd5;
  localparam logic [2:0] StFinish = 3'd7;

  // a group starts only when idle and ends once
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == StIdle);
  assert property (@(posedge clk) disable iff (!rst_n) done_o |-> $past(state_q) == StFinish);

  // the q pass starts from the wait and runs under the first dots of the step or into the finish
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_qpass_q |-> state_q == StQpass || state_q == StDot || state_q == StFinish);
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_qpass_q && $past(
      state_q
  ) == StWaitInv |-> state_q == StQpass && !issue_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == StIdle |-> !issue_valid_q || $past(
      state_q
  ) != StIdle);

  // dot results never outnumber the dots issued
  assert property (@(posedge clk) disable iff (!rst_n) dots_pending_q < LayerCountW'(MaxLayers));
  assert property (@(posedge clk) disable iff (!rst_n)
      dot_valid_i |-> dots_pending_q != '0 || $past(
      dots_pending_q
  ) != '0);

  // the pivot norm starts a square root, and the chosen set shrinks by one a step
  assert property (@(posedge clk) disable iff (!rst_n) norm_valid_i |-> sqrt_start_o);
  assert property (@(posedge clk) disable iff (!rst_n) state_q == StPick |-> remaining_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != StIdle |-> layers_q >= 4'd1 && layers_q <= 4'd8);
  assert property (@(posedge clk) disable iff (!rst_n) qcol_valid_i |-> state_q != StIdle);

endmodule

bind spt_qrd_seq spt_qrd_seq_checker u_spt_qrd_seq_checker (.*);

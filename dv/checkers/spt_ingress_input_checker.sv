module spt_ingress_input_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic          [   InUserW-1:0] s_axis_tuser_i,
    input logic                           s_axis_tlast_i,
    input logic                           s_axis_tvalid_i,
    input logic          [NumTenants-1:0] start_o,
    input logic                           beat_valid_q,
    input spt_ing_beat_t                  beat_q,
    input logic                           handle_o,
    input logic                           cut_o,
    input logic                           drop_o
);

  // at most one tenant sees a unit start, and only with a beat on the port
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start_o));
  assert property (@(posedge clk) disable iff (!rst_n)
      start_o != '0 |-> s_axis_tvalid_i && !s_axis_tlast_i);

  // every beat is presented once, in the next cycle, and the register holds between beats
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid_i |=> beat_valid_q && {beat_q.tenant, beat_q.tag} == $past(
      s_axis_tuser_i
  ) && beat_q.last == $past(
      s_axis_tlast_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_axis_tvalid_i |=> !beat_valid_q && $stable(
      beat_q
  ));

  // a registered beat is taken or dropped, never both, and a cut is taken
  assert property (@(posedge clk) disable iff (!rst_n) !(handle_o && drop_o));
  assert property (@(posedge clk) disable iff (!rst_n) cut_o |-> handle_o);
  assert property (@(posedge clk) disable iff (!rst_n) handle_o || drop_o |-> beat_valid_q);

endmodule

bind spt_ingress_input spt_ingress_input_checker u_spt_ingress_input_checker (.*);

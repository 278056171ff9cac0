module spt_ingress_rec_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] record_done_o,
    input logic                  ing_sto_slot_wr_en_o,
    input logic [           3:0] ing_sto_slot_wr_beat_o,
    input logic                  ing_sto_slot_commit_o,
    input logic                  out_valid,
    input logic                  issue,
    input logic                  start
);

  // a slot record has at most eleven beats
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_slot_wr_en_o |-> ing_sto_slot_wr_beat_o <= 4'd10);

  // one commit per record, two cycles ahead of its done pulse
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_slot_commit_o |=> !ing_sto_slot_commit_o);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(record_done_o));
  assert property (@(posedge clk) disable iff (!rst_n) !(start && (issue || out_valid)));

endmodule

bind spt_ingress_rec spt_ingress_rec_checker u_spt_ingress_rec_checker (.*);

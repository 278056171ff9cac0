module spt_ingress_chan_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic           [NumTenants-1:0]      flush_i,
    input logic           [NumTenants-1:0][1:0] occ_q,
    input logic           [NumTenants-1:0]      room_q,
    input logic           [NumTenants-1:0]      ing_qrd_matrix_valid_o,
    input spt_matrix_id_t [NumTenants-1:0]      ing_qrd_matrix_id_o,
    input logic           [NumTenants-1:0]      qrd_ing_matrix_pop_i,
    input logic           [           1:0]      rec_valid_o,
    input spt_ing_rec_t   [           1:0]      rec_o
);

  // the second close of a beat ends a job on its first beat, so only the first carries a count
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid_o[1] |-> rec_o[1].count == '0);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n) occ_q[t] <= 2'(ChanBufMatrices));
    assert property (@(posedge clk) disable iff (!rst_n)
        occ_q[t] == 2'(ChanBufMatrices) |-> !room_q[t]);

    // the oldest matrix is popped only while offered and holds still until then
    assert property (@(posedge clk) disable iff (!rst_n)
        qrd_ing_matrix_pop_i[t] && !flush_i[t] |-> ing_qrd_matrix_valid_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_qrd_matrix_valid_o[t] && !qrd_ing_matrix_pop_i[t] ##1 !flush_i[t] |->
        ing_qrd_matrix_valid_o[t] && $stable(
        ing_qrd_matrix_id_o[t]
    ));
  end

endmodule

bind spt_ingress_chan spt_ingress_chan_checker u_spt_ingress_chan_checker (.*);

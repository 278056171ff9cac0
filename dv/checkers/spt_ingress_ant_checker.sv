module spt_ingress_ant_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic          [NumTenants-1:0]              flush_i,
    input logic          [NumTenants-1:0][AntOccW-1:0] occ_q,
    input logic          [NumTenants-1:0]              room_q,
    input logic          [NumTenants-1:0]              ing_rot_elem_valid_o,
    input spt_ing_elem_t [NumTenants-1:0]              ing_rot_elem_o,
    input logic          [NumTenants-1:0]              rot_ing_elem_pop_i,
    input logic          [NumTenants-1:0]              lookup_req_o,
    input logic          [NumTenants-1:0]              lookup_take_i,
    input spt_tag_t      [NumTenants-1:0]              ing_rot_done_tag_o
);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    // buffer bounds
    assert property (@(posedge clk) disable iff (!rst_n) occ_q[t] <= AntOccW'(AntBufElems));
    assert property (@(posedge clk) disable iff (!rst_n)
        occ_q[t] == AntOccW'(AntBufElems) |-> !room_q[t]);

    // an offered element stays offered and unchanged until it is popped
    assert property (@(posedge clk) disable iff (!rst_n)
        rot_ing_elem_pop_i[t] && !flush_i[t] |-> ing_rot_elem_valid_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] && !rot_ing_elem_pop_i[t] ##1 !flush_i[t] |->
        ing_rot_elem_valid_o[t] && $stable(
        ing_rot_elem_o[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] |-> occ_q[t] != '0);

    assert property (@(posedge clk) disable iff (!rst_n) lookup_take_i[t] |-> lookup_req_o[t]);

    // the done tag never passes an offered element and never moves back between flushes
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] |-> ing_rot_done_tag_o[t] == ing_rot_elem_o[t].elem.tag);
    assert property (@(posedge clk) disable iff (!rst_n) !flush_i[t] && !$past(
        flush_i[t]
    ) |-> !tag_older(
        ing_rot_done_tag_o[t], $past(ing_rot_done_tag_o[t])
    ));
  end

endmodule

bind spt_ingress_ant spt_ingress_ant_checker u_spt_ingress_ant_checker (.*);

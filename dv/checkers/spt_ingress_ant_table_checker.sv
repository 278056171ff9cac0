module spt_ingress_ant_table_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NumTenants-1:0][   AntSlotW-1:0] rd_slot_i,
    input logic [NumTenants-1:0][    AntOccW-1:0] occ_i,
    input logic [NumTenants-1:0][AntBufElems-1:0] uncovered_q
);

  // only buffered elements wait for their matrix
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    for (genvar k = 0; k < AntBufElems; k++) begin : gen_slot
      logic [AntSlotW-1:0] offset;
      assign offset = AntSlotW'(k) - rd_slot_i[t];
      assert property (@(posedge clk) disable iff (!rst_n)
          uncovered_q[t][k] |-> AntOccW'(offset) < occ_i[t]);
    end
  end

endmodule

bind spt_ingress_ant_table spt_ingress_ant_table_checker u_spt_ingress_ant_table_checker (.*);

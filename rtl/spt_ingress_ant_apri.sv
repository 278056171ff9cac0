module spt_ingress_ant_apri
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic               [NumTenants-1:0]                  flush_i,
    input  logic                                                 write_valid_i,
    input  spt_tenant_t                                          write_tenant_i,
    input  logic               [  AntSlotW-1:0]                  write_slot_i,
    // verilator lint_off UNUSEDSIGNAL
    // an element is found by its tag and index
    input  spt_ing_ant_meta_t                                    write_meta_i,
    input  spt_ing_ant_meta_t  [NumTenants-1:0][AntBufElems-1:0] meta_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               [NumTenants-1:0][   AntSlotW-1:0] rd_slot_i,
    input  logic               [NumTenants-1:0][    AntOccW-1:0] occ_i,
    input  logic               [NumTenants-1:0]                  retire_i,
    input  logic               [NumTenants-1:0][AntBufElems-1:0] uncovered_i,
    input  logic                                                 apri_unit_valid_i,
    input  spt_tenant_t                                          apri_unit_tenant_i,
    input  spt_ing_apri_meta_t                                   apri_unit_meta_i,
    output spt_tenant_t                                          apri_query_tenant_o,
    output spt_ing_apri_meta_t                                   apri_query_meta_o,
    input  logic                                                 apri_query_hit_i,
    output logic               [NumTenants-1:0][AntBufElems-1:0] has_unit_o,
    output spt_elems_t         [NumTenants-1:0]                  accepted_o
);

  logic [NumTenants-1:0][AntBufElems-1:0] has_unit_q;
  logic [NumTenants-1:0][AntBufElems-1:0] wait_q;
  logic                                   staged_unit_hit;

  // the element in the write register looks up its unit, which may also be written now
  assign apri_query_tenant_o = write_tenant_i;
  assign apri_query_meta_o = '{tag: write_meta_i.tag, index: write_meta_i.index};
  assign staged_unit_hit = apri_unit_valid_i && apri_unit_tenant_i == write_tenant_i &&
      apri_unit_meta_i == apri_query_meta_o;

  // An element of a flagged job is accepted once it is covered and its a-priori unit has arrived.
  // The unit is looked up among the waiting units when the element is written, and a unit written
  // later finds its element among the buffered ones. The count is taken in the cycle in which the
  // last of the two flags is set, so it always precedes the hand-off to the rotation.
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic [AntBufElems-1:0] staged;
    logic [AntBufElems-1:0] unit_hit;
    logic [AntBufElems-1:0] waiting;
    logic [AntBufElems-1:0] accepted;
    logic [AntBufElems-1:0] leaving;
    logic [AntBufElems-1:0] has_unit_d;
    logic [AntBufElems-1:0] wait_d;

    always_comb begin
      for (int unsigned k = 0; k < AntBufElems; k++) begin
        logic [AntSlotW-1:0] offset;
        offset = AntSlotW'(k) - rd_slot_i[t];
        staged[k] = write_valid_i && write_tenant_i == spt_tenant_t'(t) &&
            write_slot_i == AntSlotW'(k);
        leaving[k] = retire_i[t] && rd_slot_i[t] == AntSlotW'(k);
        unit_hit[k] = apri_unit_valid_i && apri_unit_tenant_i == spt_tenant_t'(t) &&
            AntOccW'(offset) < occ_i[t] && meta_i[t][k].tag == apri_unit_meta_i.tag &&
            meta_i[t][k].index == apri_unit_meta_i.index;
        if (flush_i[t]) begin
          has_unit_d[k] = 1'b0;
        end else if (staged[k]) begin
          has_unit_d[k] = apri_query_hit_i || staged_unit_hit;
        end else begin
          has_unit_d[k] = has_unit_q[t][k] || unit_hit[k];
        end
        waiting[k] = staged[k] ? write_meta_i.apri : wait_q[t][k];
        accepted[k] = !flush_i[t] && waiting[k] && has_unit_d[k] && !uncovered_i[t][k] &&
            !leaving[k];
        wait_d[k] = !flush_i[t] && !leaving[k] && waiting[k] && !accepted[k];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        has_unit_q[t] <= '0;
        wait_q[t]     <= '0;
      end else begin
        has_unit_q[t] <= has_unit_d;
        wait_q[t]     <= wait_d;
      end
    end

    assign accepted_o[t] = spt_elems_t'($countones(accepted));

  end

  assign has_unit_o = has_unit_q;

endmodule

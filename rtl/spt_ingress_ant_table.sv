module spt_ingress_ant_table
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic               [NumTenants-1:0]               flush_i,
    input  logic                                              write_valid_i,
    input  spt_tenant_t                                       write_tenant_i,
    input  logic               [  AntSlotW-1:0]               write_slot_i,
    input  spt_ing_ant_meta_t                                 write_meta_i,
    input  logic                                              write_uncovered_i,
    output logic                                              write_cleared_o,
    input  logic               [NumTenants-1:0][AntSlotW-1:0] rd_slot_i,
    input  logic               [NumTenants-1:0][ AntOccW-1:0] occ_i,
    input  logic               [NumTenants-1:0]               retire_i,
    input  logic               [NumTenants-1:0][AntSlotW-1:0] cand_slot_i,
    output spt_ing_ant_meta_t  [NumTenants-1:0]               cand_o,
    output logic               [NumTenants-1:0]               cand_staged_o,
    output logic               [NumTenants-1:0]               cand_unit_o,
    input  spt_tag_t           [NumTenants-1:0]               chan_live_tag_i,
    input  logic                                              chan_cover_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the flags are cleared by tenant, tag and new count
    input  spt_ing_cover_t                                    chan_cover_i,
    // verilator lint_on UNUSEDSIGNAL
    output spt_elems_t                                        cover_waiting_o,
    input  logic                                              apri_unit_valid_i,
    input  spt_tenant_t                                       apri_unit_tenant_i,
    input  spt_ing_apri_meta_t                                apri_unit_meta_i,
    output spt_tenant_t                                       apri_query_tenant_o,
    output spt_ing_apri_meta_t                                apri_query_meta_o,
    input  logic                                              apri_query_hit_i,
    output spt_elems_t         [NumTenants-1:0]               apri_accepted_o
);

  spt_ing_ant_meta_t [NumTenants-1:0][AntBufElems-1:0] meta_q;
  logic              [NumTenants-1:0][AntBufElems-1:0] uncovered_q;
  logic              [NumTenants-1:0][AntBufElems-1:0] uncovered_d;
  logic              [NumTenants-1:0][AntBufElems-1:0] has_unit_q;

  always_ff @(posedge clk) begin
    if (write_valid_i) begin
      meta_q[write_tenant_i][write_slot_i] <= write_meta_i;
    end
  end

  // head candidates, from the write register until the table is written
  for (genvar t = 0; t < NumTenants; t++) begin : gen_cand
    assign cand_staged_o[t] = write_valid_i && write_tenant_i == spt_tenant_t'(t) &&
        write_slot_i == cand_slot_i[t];
    assign cand_o[t] = cand_staged_o[t] ? write_meta_i : meta_q[t][cand_slot_i[t]];
    assign cand_unit_o[t] = has_unit_q[t][cand_slot_i[t]];
  end

  // waiting elements of the channel ingest job of each tenant
  spt_elems_t [NumTenants-1:0] waiting_count;

  for (genvar t = 0; t < NumTenants; t++) begin : gen_waiting
    logic [AntBufElems-1:0] waiting;

    always_comb begin
      for (int unsigned k = 0; k < AntBufElems; k++) begin
        waiting[k] = uncovered_q[t][k] && meta_q[t][k].tag == chan_live_tag_i[t];
      end
    end

    assign waiting_count[t] = spt_elems_t'($countones(waiting));
  end

  assign cover_waiting_o = waiting_count[chan_cover_i.tenant];

  // the accepted elements lose their flags in the next cycle, before the tenant's next matrix
  logic                          clear_valid_q;
  spt_tenant_t                   clear_tenant_q;
  spt_tag_t                      clear_tag_q;
  logic        [     CountW-1:0] clear_count_q;
  logic        [AntBufElems-1:0] clear_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= chan_cover_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (chan_cover_valid_i) begin
      clear_tenant_q <= chan_cover_i.tenant;
      clear_tag_q    <= chan_cover_i.tag;
      clear_count_q  <= chan_cover_i.count_new;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < AntBufElems; k++) begin
      clear_hit[k] = clear_valid_q && meta_q[clear_tenant_q][k].tag == clear_tag_q &&
          CountW'(meta_q[clear_tenant_q][k].index) < clear_count_q;
    end
    write_cleared_o = clear_valid_q && clear_tenant_q == write_tenant_i &&
        clear_tag_q == write_meta_i.tag && CountW'(write_meta_i.index) < clear_count_q;
  end

  // elements buffered before their group's matrix arrived
  for (genvar t = 0; t < NumTenants; t++) begin : gen_uncovered

    always_comb begin
      for (int unsigned k = 0; k < AntBufElems; k++) begin
        if (flush_i[t]) begin
          uncovered_d[t][k] = 1'b0;
        end else if (write_valid_i && write_tenant_i == spt_tenant_t'(t) &&
                     write_slot_i == AntSlotW'(k)) begin
          uncovered_d[t][k] = write_uncovered_i && !write_cleared_o;
        end else if (retire_i[t] && rd_slot_i[t] == AntSlotW'(k)) begin
          uncovered_d[t][k] = 1'b0;
        end else if (clear_tenant_q == spt_tenant_t'(t) && clear_hit[k]) begin
          uncovered_d[t][k] = 1'b0;
        end else begin
          uncovered_d[t][k] = uncovered_q[t][k];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uncovered_q[t] <= '0;
      end else begin
        uncovered_q[t] <= uncovered_d[t];
      end
    end

  end

  // flagged elements wait for their a-priori units
  spt_ingress_ant_apri u_apri (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush_i            (flush_i),
      .write_valid_i      (write_valid_i),
      .write_tenant_i     (write_tenant_i),
      .write_slot_i       (write_slot_i),
      .write_meta_i       (write_meta_i),
      .meta_i             (meta_q),
      .rd_slot_i          (rd_slot_i),
      .occ_i              (occ_i),
      .retire_i           (retire_i),
      .uncovered_i        (uncovered_d),
      .apri_unit_valid_i  (apri_unit_valid_i),
      .apri_unit_tenant_i (apri_unit_tenant_i),
      .apri_unit_meta_i   (apri_unit_meta_i),
      .apri_query_tenant_o(apri_query_tenant_o),
      .apri_query_meta_o  (apri_query_meta_o),
      .apri_query_hit_i   (apri_query_hit_i),
      .has_unit_o         (has_unit_q),
      .accepted_o         (apri_accepted_o)
  );

endmodule

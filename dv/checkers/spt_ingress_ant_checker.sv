module spt_ingress_ant_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter int unsigned ClosedEntryW = 1 + TagW + CountW
) (
    input logic clk,
    input logic rst_n,
    input logic [NumTenants-1:0] flush_i,
    input logic [NumTenants-1:0][AntOccW-1:0] occ_q,
    input logic [NumTenants-1:0] room_q,
    input logic [NumTenants-1:0] ing_rot_elem_valid_o,
    input spt_ing_elem_t [NumTenants-1:0] ing_rot_elem_o,
    input logic [NumTenants-1:0] rot_ing_elem_pop_i,
    input logic [NumTenants-1:0] lookup_req_o,
    input logic [NumTenants-1:0] lookup_take_i,
    input logic lookup_valid_i,
    input spt_tenant_t lookup_tenant_i,
    input spt_tag_t [NumTenants-1:0] lookup_tag_o,
    input logic [NumTenants-1:0][AntSlotW-1:0] rd_slot_q,
    input logic write_valid_q,
    input spt_tenant_t write_tenant_q,
    input logic [AntSlotW-1:0] write_slot_q,
    input spt_ing_ant_meta_t write_meta_q,
    input spt_tag_t [NumTenants-1:0] ing_rot_done_tag_o,
    input spt_elems_t [NumTenants-1:0] elem_in_o,
    input logic [NumTenants-1:0] closed_insert,
    input logic [NumTenants-1:0] closed_found,
    input logic [NumTenants-1:0][ApriOccW-1:0] apri_pend_i,
    input spt_ing_apri_meta_t [NumTenants-1:0] apri_head_meta_i,
    input logic [NumTenants-1:0] apri_consume_o,
    input logic [NumTenants-1:0] discard_o,
    input logic [NumTenants-1:0] retire_o,
    input logic [NumTenants-1:0][AntSlotW-1:0] cand_slot_o,
    input spt_ing_ant_meta_t [NumTenants-1:0] cand_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the valid bit of an entry is counted
    input logic [NumTenants-1:0][ClosedCoverDepth-1:0][ClosedEntryW-1:0] closed_q
    // verilator lint_on UNUSEDSIGNAL
);

  // channel-count table occupancy against its bound
  localparam int unsigned ClosedCoverBound = ChanBufMatrices + QBuffers + 1;
  localparam int unsigned ClosedCountW = $clog2(ClosedCoverDepth + 1);

  logic [NumTenants-1:0][ClosedCountW-1:0] closed_used;
  logic [ClosedCountW-1:0] closed_most;
  logic [ClosedCountW-1:0] closed_peak_q;

  always_comb begin
    closed_most = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      closed_used[t] = '0;
      for (int unsigned k = 0; k < ClosedCoverDepth; k++) begin
        closed_used[t] += ClosedCountW'(closed_q[t][k][ClosedEntryW-1]);
      end
      if (closed_used[t] > closed_most) begin
        closed_most = closed_used[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_peak_q <= '0;
    end else if (closed_most > closed_peak_q) begin
      closed_peak_q <= closed_most;
    end
  end

  final begin
    $display("ingress_ant channel-count table peak %0d of %0d", closed_peak_q, ClosedCoverBound);
  end

  // tags written to the element table, for the lookup check
  logic [NumTenants-1:0][AntBufElems-1:0] written_q;
  spt_tag_t [NumTenants-1:0][AntBufElems-1:0] written_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (write_valid_q) begin
      written_q[write_tenant_q][write_slot_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      written_tag_q[write_tenant_q][write_slot_q] <= write_meta_q.tag;
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic [AntOccW:0] counted_q;
    logic head_staged;
    logic head_known;
    spt_tag_t head_tag;

    // a lookup names the tag of the oldest buffered element, as written to the table
    assign head_staged = write_valid_q && write_tenant_q == spt_tenant_t'(t) &&
        write_slot_q == rd_slot_q[t];
    assign head_known = head_staged || written_q[t][rd_slot_q[t]];
    assign head_tag = head_staged ? write_meta_q.tag : written_tag_q[t][rd_slot_q[t]];

    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_req_o[t] |-> head_known && lookup_tag_o[t] == head_tag);

    // The channel compare (live_hit) also reads the candidate of an empty buffer, an unwritten or
    // stale table entry. Only a valid candidate may be accepted or discarded, and it is a written
    // element.
    logic cand_valid;
    logic cand_valid_q;
    logic cand_staged;
    logic cand_known;
    spt_tag_t cand_tag;

    assign cand_valid = occ_q[t] != AntOccW'(retire_o[t]);
    assign cand_staged = write_valid_q && write_tenant_q == spt_tenant_t'(t) &&
        write_slot_q == cand_slot_o[t];
    assign cand_known = cand_staged || written_q[t][cand_slot_o[t]];
    assign cand_tag = cand_staged ? write_meta_q.tag : written_tag_q[t][cand_slot_o[t]];

    assert property (@(posedge clk) disable iff (!rst_n)
        cand_valid |-> cand_known && cand_i[t].tag == cand_tag)
    else
      $error(
          "t%0d candidate slot %0d occ %0d retire %0d staged %0d written %0d tag %0d expected %0d",
          t,
          cand_slot_o[t],
          occ_q[t],
          retire_o[t],
          cand_staged,
          written_q[t][cand_slot_o[t]],
          cand_i[t].tag,
          cand_tag
      );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_valid_q <= 1'b0;
      end else begin
        cand_valid_q <= cand_valid;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] || discard_o[t] |-> cand_valid_q);

    // head_apri_q is loaded from the candidate every cycle, so while the buffer is empty it follows
    // an unwritten or stale table entry. It decides the offer only behind head_acc_q, and the head
    // must then be valid. The flags are generate-local, so they are read by upward reference.
    logic head_valid_q;
    logic apri_used;

    assign apri_used = spt_ingress_ant_stream.gen_tenant[t].head_acc_q &&
        !spt_ingress_ant_stream.gen_tenant[t].head_adisc_q && !flush_i[t];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else begin
        head_valid_q <= cand_valid && !flush_i[t];
      end
    end

    a_head_apri_valid :
    assert property (@(posedge clk) disable iff (!rst_n) apri_used |-> head_valid_q);

    // the kept channel count names the element at the head, or has just arrived, so it never
    // outlives the last buffered element of its tag
    logic cov_valid;
    spt_tag_t cov_tag;
    logic head_here;
    spt_tag_t head_meta_tag;

    assign cov_valid = spt_ingress_ant_stream.gen_tenant[t].cov_valid_q;
    assign cov_tag = spt_ingress_ant_stream.gen_tenant[t].cov_tag_q;
    assign head_here = spt_ingress_ant_stream.gen_tenant[t].head_valid_q;
    assign head_meta_tag = spt_ingress_ant_stream.gen_tenant[t].head_q.tag;

    a_cov_at_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        cov_valid |-> (head_here && head_meta_tag == cov_tag) ||
        $past(
        lookup_valid_i && lookup_tenant_i == spt_tenant_t'(t)
    ));

    // ELEMS_IN counts an element once, when it is accepted, so an element is counted before it
    // leaves for the rotation, and one counted and not yet handed on is still in the buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counted_q <= '0;
      end else if (flush_i[t]) begin
        counted_q <= '0;
      end else begin
        counted_q <= counted_q + (AntOccW + 1)'(elem_in_o[t]) -
            (AntOccW + 1)'(ing_rot_elem_valid_o[t] && rot_ing_elem_pop_i[t]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] |-> counted_q != '0);
    assert property (@(posedge clk) disable iff (!rst_n || flush_i[t])
        counted_q <= (AntOccW + 1)'(occ_q[t]));

    // a channel count is never lost for want of a table entry
    assert property (@(posedge clk) disable iff (!rst_n) closed_insert[t] |-> closed_found[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        closed_used[t] <= ClosedCountW'(ClosedCoverBound));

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

    // an offered element of a flagged job has its own a-priori unit first in line, and the pop
    // takes that unit
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_rot_elem_valid_o[t] && ing_rot_elem_o[t].apri |-> apri_pend_i[t] != '0 &&
        apri_head_meta_i[t].tag == ing_rot_elem_o[t].elem.tag &&
        apri_head_meta_i[t].index == ing_rot_elem_o[t].elem.index);
    assert property (@(posedge clk) disable iff (!rst_n)
        apri_consume_o[t] |-> ing_rot_elem_valid_o[t] && rot_ing_elem_pop_i[t] &&
        ing_rot_elem_o[t].apri);
    assert property (@(posedge clk) disable iff (!rst_n)
        !(discard_o[t] && ing_rot_elem_valid_o[t]));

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

bind spt_ingress_ant_stream spt_ingress_ant_checker u_spt_ingress_ant_checker (.*);

module spt_ingress_jobs_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter int unsigned Streams = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NumTenants-1:0] flush_i,
    input logic [NumTenants-1:0][TagW-1:0] desc_ing_next_tag_i,
    input spt_tag_t [NumTenants-1:0] next_tag_q,
    input logic [Streams-1:0][1:0] rec_valid_i,
    input spt_ing_rec_t [Streams-1:0][1:0] rec_i,
    input logic [Streams-1:0][1:0] rec_valid_q,
    input spt_ing_rec_t [Streams-1:0][1:0] rec_q,
    input spt_tag_t [NumTenants-1:0] close_pos_q,
    input spt_tag_t [Streams-1:0][NumTenants-1:0] closed_pos_q,
    input logic ing_desc_close_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // the order check reads the tenant and tag of a close
    input spt_close_t ing_desc_close_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumTenants-1:0] lookup_take_o,
    input logic [NumTenants-1:0] close_skip,
    input logic [NumTenants-1:0] close_grant,
    input logic close_found,
    input spt_tenant_t close_tenant,
    input spt_tag_t close_tag,
    input spt_ing_rec_data_t [Streams-1:0] rec_rdata
);

  // a submit moves the next tag by one
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_ing_next_tag_i[t] == next_tag_q[t] || desc_ing_next_tag_i[t] == next_tag_q[t] + 1'b1);
    assert property (@(posedge clk) disable iff (!rst_n)
        TagW'(next_tag_q[t] - close_pos_q[t]) <= TagW'(QueueDepth));
    // no stream's closed position falls behind the emitter, whatever the share of malformed and
    // unflagged jobs
    for (genvar s = 0; s < Streams; s++) begin : gen_closed
      assert property (@(posedge clk) disable iff (!rst_n || flush_i[t]) !tag_older(
          closed_pos_q[s][t], close_pos_q[t]
      ));
    end
  end

  // close records: two at most, of one tenant, second only behind a first
  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid_i[s][1] |-> rec_valid_i[s][0] && rec_i[s][1].tenant == rec_i[s][0].tenant &&
        rec_i[s][1].tag != rec_i[s][0].tag);

    // A record is live from its write until the emitter passes its job. A write never lands on a
    // live record, and the emitter reads back what was written for the job.
    logic              [NumTenants-1:0][QueueDepth-1:0] live_q;
    spt_ing_rec_data_t [NumTenants-1:0][QueueDepth-1:0] stored_q;
    logic                                               read_q;
    spt_tenant_t                                        read_tenant_q;
    spt_ing_rec_data_t                                  read_expect_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q <= '0;
      end else begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          if (close_grant[t] || close_skip[t]) begin
            live_q[t][close_pos_q[t][QueueSlotW-1:0]] <= 1'b0;
          end
          if (flush_i[t]) begin
            live_q[t] <= '0;
          end
        end
        for (int unsigned r = 0; r < 2; r++) begin
          if (rec_valid_q[s][r] && !flush_i[rec_q[s][r].tenant]) begin
            live_q[rec_q[s][r].tenant][rec_q[s][r].tag[QueueSlotW-1:0]] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned r = 0; r < 2; r++) begin
        if (rec_valid_q[s][r]) begin
          stored_q[rec_q[s][r].tenant][rec_q[s][r].tag[QueueSlotW-1:0]] <= '{
              fault: rec_q[s][r].fault,
              rank: rec_q[s][r].rank,
              count: rec_q[s][r].count
          };
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= close_found && live_q[close_tenant][close_tag[QueueSlotW-1:0]];
      end
    end

    always_ff @(posedge clk) begin
      read_tenant_q <= close_tenant;
      read_expect_q <= stored_q[close_tenant][close_tag[QueueSlotW-1:0]];
    end

    assert property (@(posedge clk) disable iff (!rst_n || flush_i[read_tenant_q])
        read_q |-> rec_rdata[s] == read_expect_q);

    for (genvar r = 0; r < 2; r++) begin : gen_write
      logic                         write;
      spt_tenant_t                  tenant;
      logic        [QueueSlotW-1:0] slot;

      assign write  = rec_valid_q[s][r] && !flush_i[rec_q[s][r].tenant];
      assign tenant = rec_q[s][r].tenant;
      assign slot   = rec_q[s][r].tag[QueueSlotW-1:0];

      assert property (@(posedge clk) disable iff (!rst_n) write |-> !live_q[tenant][slot]);
    end
  end

  // Closes leave in tag order per tenant. A malformed job that the emitter passes counts as a
  // close two cycles later, when a close selected with it would leave, so that the order check
  // never compares with a tag that a run of malformed jobs has wrapped.
  for (genvar t = 0; t < NumTenants; t++) begin : gen_order
    spt_tag_t last_tag_q;
    logic     last_valid_q;
    logic     skip_s1_q;
    spt_tag_t skip_s1_tag_q;
    logic     skip_s2_q;
    spt_tag_t skip_s2_tag_q;
    logic     close_here;

    assign close_here = ing_desc_close_valid_o && ing_desc_close_o.tenant == spt_tenant_t'(t);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid_q <= 1'b0;
        last_tag_q   <= '0;
        skip_s1_q    <= 1'b0;
        skip_s2_q    <= 1'b0;
      end else if (flush_i[t]) begin
        last_valid_q <= 1'b0;
        skip_s1_q    <= 1'b0;
        skip_s2_q    <= 1'b0;
      end else begin
        skip_s1_q <= close_skip[t];
        skip_s2_q <= skip_s1_q;
        if (close_skip[t]) begin
          skip_s1_tag_q <= close_pos_q[t];
        end
        if (skip_s1_q) begin
          skip_s2_tag_q <= skip_s1_tag_q;
        end
        if (close_here) begin
          last_valid_q <= 1'b1;
          last_tag_q   <= ing_desc_close_o.tag;
        end else if (skip_s2_q) begin
          last_valid_q <= 1'b1;
          last_tag_q   <= skip_s2_tag_q;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) !(close_here && skip_s2_q));
    assert property (@(posedge clk) disable iff (!rst_n) close_here && last_valid_q |-> tag_older(
        last_tag_q, ing_desc_close_o.tag
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_take_o));

endmodule

bind spt_ingress_jobs spt_ingress_jobs_checker #(.Streams(Streams)) u_spt_ingress_jobs_checker (.*);

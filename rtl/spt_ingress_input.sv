module spt_ingress_input
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter int unsigned DataW = AntDataW
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic          [NumTenants-1:0]                 en_i,
    input  logic          [NumTenants-1:0]                 flush_i,
    input  logic          [NumTenants-1:0]                 room_i,
    input  logic          [     DataW-1:0]                 s_axis_tdata_i,
    input  logic          [   InUserW-1:0]                 s_axis_tuser_i,
    input  logic                                           s_axis_tlast_i,
    input  logic                                           s_axis_tvalid_i,
    input  logic          [NumTenants-1:0]                 cur_valid_i,
    input  spt_tag_t      [NumTenants-1:0]                 cur_tag_i,
    input  spt_job_t      [NumTenants-1:0]                 cur_job_i,
    input  logic          [NumTenants-1:0]                 nxt_valid_i,
    input  spt_tag_t      [NumTenants-1:0]                 nxt_tag_i,
    input  spt_job_t      [NumTenants-1:0]                 nxt_job_i,
    input  spt_tag_t      [           1:0][NumTenants-1:0] other_pos_i,
    input  logic          [    CountW-1:0]                 cut_count_i,
    output logic          [NumTenants-1:0]                 start_o,
    output spt_ing_beat_t                                  beat_o,
    output logic          [     DataW-1:0]                 beat_data_o,
    output logic                                           handle_o,
    output logic                                           cut_o,
    output logic                                           drop_o,
    output spt_job_t                                       job_o,
    output spt_tag_t                                       job_tag_o,
    output spt_ing_rec_t                                   cut_rec_o
);

  // input register
  // The tenant bits fan out to every per-tenant table, so the beat is classified and written a
  // cycle after it arrives. Enable, reset and the ready bit are sampled at arrival, where the rules
  // judge them.
  spt_tenant_t               in_tenant;
  logic                      beat_valid_q;
  spt_ing_beat_t             beat_q;
  logic          [DataW-1:0] beat_data_q;

  assign in_tenant = s_axis_tuser_i[InUserW-1:TagW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= s_axis_tvalid_i;
      if (s_axis_tvalid_i) begin
        beat_q <= '{
            tenant: in_tenant,
            tag: s_axis_tuser_i[TagW-1:0],
            last: s_axis_tlast_i,
            live: en_i[in_tenant] && !flush_i[in_tenant],
            room: room_i[in_tenant]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid_i) begin
      beat_data_q <= s_axis_tdata_i;
    end
  end

  // arriving beat that can start a unit, from the raw valid, TLAST and tenant only
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      start_o[t] = s_axis_tvalid_i && !s_axis_tlast_i && in_tenant == spt_tenant_t'(t);
    end
  end

  // tag against the ingest job and the next job
  spt_tenant_t    tenant;
  spt_ing_judge_t verdict;

  assign tenant = beat_q.tenant;
  assign verdict = judge_beat(
      beat_valid_q,
      beat_q.live,
      flush_i[tenant],
      beat_q.tag,
      cur_valid_i[tenant],
      cur_tag_i[tenant],
      nxt_valid_i[tenant],
      nxt_tag_i[tenant]
  );

  assign handle_o = verdict.handle;
  assign cut_o = verdict.cut;
  assign drop_o = verdict.drop;
  assign job_o = verdict.cut ? nxt_job_i[tenant] : cur_job_i[tenant];
  assign job_tag_o = verdict.cut ? nxt_tag_i[tenant] : cur_tag_i[tenant];

  // other streams that had closed the job before this beat
  logic [RankW-1:0] cut_rank;

  assign cut_rank = close_rank(
      cur_tag_i[tenant], other_pos_i[0][tenant], other_pos_i[1][tenant], 1'b1
  );

  // a beat of the next job closes the ingest job with its partial unit
  assign cut_rec_o = '{
          tenant: tenant,
          tag: cur_tag_i[tenant],
          fault: FaultCut,
          rank: cut_rank,
          count: cut_count_i
      };

  assign beat_o = beat_q;
  assign beat_data_o = beat_data_q;

endmodule

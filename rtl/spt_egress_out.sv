module spt_egress_out
  import spt_pkg::*;
  import spt_egress_pkg::*;
#(
    parameter int unsigned IndexW = RobW
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush_i,

    input  logic        [NumTenants-1:0][IndexW-1:0] head_i,
    input  logic        [NumTenants-1:0]             head_done_i,
    output logic                                     retire_o,
    output spt_tenant_t                              retire_tenant_o,

    output logic      [NumTenants-1:0]                   data_rd_en_o,
    output logic      [NumTenants-1:0][IndexW+BeatW-1:0] data_rd_addr_o,
    input  logic      [NumTenants-1:0][    LlrDataW-1:0] data_rd_data_i,
    output logic      [NumTenants-1:0]                   meta_rd_en_o,
    output logic      [NumTenants-1:0][      IndexW-1:0] meta_rd_addr_o,
    input  egr_meta_t [NumTenants-1:0]                   meta_rd_data_i,

    output logic [  LlrDataW-1:0] m_axis_llr_tdata_o,
    output logic [  LlrKeepW-1:0] m_axis_llr_tkeep_o,
    output logic [   TenantW-1:0] m_axis_llr_tdest_o,
    output logic [  OutUserW-1:0] m_axis_llr_tuser_o,
    output logic                  m_axis_llr_tlast_o,
    output logic                  m_axis_llr_tvalid_o,
    input  logic                  m_axis_llr_tready_i,
    input  logic [NumTenants-1:0] llr_tenant_ready_i,

    output logic                         sent_valid_o,
    output spt_tenant_t                  sent_tenant_o,
    output spt_tag_t                     sent_tag_o,
    output logic                         sent_exhausted_o,
    output logic        [NumTenants-1:0] busy_o
);

  localparam int unsigned FifoW = $clog2(OutFifoDepth);
  localparam int unsigned FifoCountW = $clog2(OutFifoDepth + 1);
  localparam int unsigned PrefetchBeats = 2;

  typedef enum logic [1:0] {
    PfEmpty  = 2'd0,
    PfSecond = 2'd1,
    PfWait   = 2'd2,
    PfFull   = 2'd3
  } pf_state_e;

  function automatic logic [LlrKeepW-1:0] keep_mask(logic [ByteCountW-1:0] bytes);
    keep_mask = LlrKeepW'((17'd1 << bytes) - 17'd1);
  endfunction

  // The first two beats of every complete head are read ahead into registers of its tenant, through
  // the tenant's own data and meta read ports, so that a head becomes a candidate at a fixed time
  // whatever the other tenants do. The stream reads of beats 2 and 3 use the port of the tenant on
  // the output and delay only that tenant's next read-ahead.
  pf_state_e   [  NumTenants-1:0]                                  pf_state_q;
  logic        [  NumTenants-1:0][PrefetchBeats-1:0][LlrDataW-1:0] pf_data_q;
  egr_meta_t   [  NumTenants-1:0]                                  pf_meta_q;
  logic        [  NumTenants-1:0]                                  pf_read;
  logic        [  NumTenants-1:0]                                  pf_rd_b;
  logic        [  NumTenants-1:0]                                  pf_rd_second_b;
  logic        [  NumTenants-1:0]                                  pf_rd_c;
  logic        [  NumTenants-1:0]                                  pf_rd_second_c;

  // element on the output
  spt_tenant_t                                                     cur_tenant_q;
  logic        [      IndexW-1:0]                                  cur_index_q;
  egr_meta_t                                                       cur_meta_q;
  logic        [    LlrDataW-1:0]                                  second_q;
  logic                                                            second_held_q;
  logic        [       BeatW-1:0]                                  reads_left_q;
  spt_tenant_t                                                     sel_last_q;
  logic        [  NumTenants-1:0]                                  candidate;
  logic                                                            candidate_any;
  spt_tenant_t                                                     sel;
  logic                                                            select;
  logic                                                            pending;
  logic                                                            out_load;

  // stream reads of beats 2 and 3, request registered (b) and data returned (c)
  logic                                                            first_read;
  logic                                                            next_read;
  logic        [  NumTenants-1:0]                                  stream_port;
  logic                                                            stream_b;
  logic        [       BeatW-1:0]                                  stream_beat_b;
  logic                                                            stream_c;
  logic        [       BeatW-1:0]                                  stream_beat_c;
  egr_beat_t                                                       stream_beat;

  // beat fifo behind the output register
  egr_beat_t   [OutFifoDepth-1:0]                                  fifo_q;
  logic        [       FifoW-1:0]                                  fifo_rptr_q;
  logic        [       FifoW-1:0]                                  fifo_wptr_q;
  logic        [  FifoCountW-1:0]                                  fifo_count_q;
  logic                                                            fifo_push;
  logic                                                            fifo_pop;
  logic                                                            stream_take;
  logic                                                            second_take;

  // output register
  logic                                                            out_valid_q;
  logic        [    LlrDataW-1:0]                                  out_data_q;
  logic        [    LlrKeepW-1:0]                                  out_keep_q;
  spt_tenant_t                                                     out_dest_q;
  logic        [    OutUserW-1:0]                                  out_user_q;
  logic                                                            out_last_q;
  logic                                                            out_done;

  // events
  logic                                                            event_valid_q;
  spt_tenant_t                                                     event_tenant_q;
  spt_tag_t                                                        event_tag_q;
  logic                                                            event_exhausted_q;

  // next element, round robin among full read-ahead registers with a ready consumer
  always_comb begin
    out_load = !out_valid_q || m_axis_llr_tready_i;
    pending  = reads_left_q != '0 || second_held_q || stream_b || stream_c || fifo_count_q != '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      candidate[t] = pf_state_q[t] == PfFull && llr_tenant_ready_i[t] && !flush_i[t];
    end
    select = out_load && !pending && candidate_any;
  end

  spt_rr_pick #(
      .Count   (NumTenants),
      .HoldLast(1'b1)
  ) u_pick (
      .request_i(candidate),
      .last_i   (sel_last_q),
      .valid_o  (candidate_any),
      .index_o  (sel)
  );

  assign retire_o        = select;
  assign retire_tenant_o = sel;

  // read ports, stream beats ahead of the read-ahead
  always_comb begin
    first_read = select && pf_meta_q[sel].last_beat > BeatW'(PrefetchBeats - 1);
    next_read  = reads_left_q != '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      stream_port[t] = (first_read && sel == spt_tenant_t'(t)) ||
          (next_read && cur_tenant_q == spt_tenant_t'(t));
      pf_read[t] = !flush_i[t] && !stream_port[t] &&
          ((pf_state_q[t] == PfEmpty && head_done_i[t]) || pf_state_q[t] == PfSecond);
      data_rd_en_o[t] = stream_port[t] || pf_read[t];
      meta_rd_en_o[t] = pf_read[t] && pf_state_q[t] == PfEmpty;
      meta_rd_addr_o[t] = head_i[t];
      if (first_read && sel == spt_tenant_t'(t)) begin
        data_rd_addr_o[t] = {head_i[t], BeatW'(PrefetchBeats)};
      end else if (next_read && cur_tenant_q == spt_tenant_t'(t)) begin
        data_rd_addr_o[t] = {cur_index_q, BeatW'(PrefetchBeats + 1)};
      end else begin
        data_rd_addr_o[t] = {head_i[t], BeatW'(pf_state_q[t] == PfSecond)};
      end
    end
  end

  // read tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_rd_b        <= '0;
      pf_rd_second_b <= '0;
      pf_rd_c        <= '0;
      pf_rd_second_c <= '0;
      stream_b       <= 1'b0;
      stream_beat_b  <= '0;
      stream_c       <= 1'b0;
      stream_beat_c  <= '0;
    end else begin
      pf_rd_b        <= pf_read;
      pf_rd_c        <= pf_rd_b;
      pf_rd_second_c <= pf_rd_second_b;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        pf_rd_second_b[t] <= pf_state_q[t] == PfSecond;
      end
      stream_b <= first_read || next_read;
      stream_c <= stream_b;
      if (first_read || next_read) begin
        stream_beat_b <= first_read ? BeatW'(PrefetchBeats) : BeatW'(PrefetchBeats + 1);
      end
      if (stream_b) begin
        stream_beat_c <= stream_beat_b;
      end
    end
  end

  // read-ahead state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state_q <= {NumTenants{PfEmpty}};
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          pf_state_q[t] <= PfEmpty;
        end else if (select && sel == spt_tenant_t'(t)) begin
          pf_state_q[t] <= PfEmpty;
        end else if (pf_read[t]) begin
          pf_state_q[t] <= pf_state_q[t] == PfSecond ? PfWait : PfSecond;
        end else if (pf_rd_c[t] && pf_rd_second_c[t] && pf_state_q[t] == PfWait) begin
          pf_state_q[t] <= PfFull;
        end
      end
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : gen_prefetch
    always_ff @(posedge clk) begin
      if (pf_rd_c[t]) begin
        pf_data_q[t][pf_rd_second_c[t]] <= data_rd_data_i[t];
      end
      if (pf_rd_c[t] && !pf_rd_second_c[t]) begin
        pf_meta_q[t] <= meta_rd_data_i[t];
      end
    end
  end

  // element and stream read state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_last_q    <= '0;
      reads_left_q  <= '0;
      second_held_q <= 1'b0;
    end else begin
      if (select) begin
        sel_last_q    <= sel;
        reads_left_q  <= first_read ? pf_meta_q[sel].last_beat - BeatW'(PrefetchBeats) : '0;
        second_held_q <= pf_meta_q[sel].last_beat != '0;
      end else begin
        if (next_read) begin
          reads_left_q <= reads_left_q - 1'b1;
        end
        if (second_take) begin
          second_held_q <= 1'b0;
        end
      end
    end
  end

  // the second beat is copied out so the tenant's next head can be read ahead at once
  always_ff @(posedge clk) begin
    if (select) begin
      cur_tenant_q <= sel;
      cur_index_q  <= head_i[sel];
      cur_meta_q   <= pf_meta_q[sel];
      second_q     <= pf_data_q[sel][1];
    end
  end

  // Every stream beat is written into the fifo, and one that goes straight to the output register
  // is popped in the same cycle. The fifo write then depends on flops only.
  assign stream_beat = {stream_beat_c, data_rd_data_i[cur_tenant_q]};
  assign stream_take = out_load && !select;
  assign second_take = stream_take && second_held_q;
  assign fifo_push   = stream_c;
  assign fifo_pop    = stream_take && !second_held_q && (fifo_count_q != '0 || stream_c);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rptr_q  <= '0;
      fifo_wptr_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wptr_q <= fifo_wptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rptr_q <= fifo_rptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_wptr_q] <= stream_beat;
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= select || second_held_q || fifo_count_q != '0 || stream_c;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      if (select) begin
        out_data_q <= pf_data_q[sel][0];
        out_dest_q <= sel;
        out_user_q <= {pf_meta_q[sel].exhausted, pf_meta_q[sel].last_of_job, pf_meta_q[sel].tag};
        out_last_q <= pf_meta_q[sel].last_beat == '0;
        out_keep_q <= pf_meta_q[sel].last_beat == '0 ? keep_mask(pf_meta_q[sel].bytes) : '1;
      end else if (second_held_q || fifo_count_q != '0 || stream_c) begin
        egr_beat_t beat;
        if (second_held_q) begin
          beat = {BeatW'(1), second_q};
        end else if (fifo_count_q != '0) begin
          beat = fifo_q[fifo_rptr_q];
        end else begin
          beat = stream_beat;
        end
        out_data_q <= beat.data;
        out_dest_q <= cur_tenant_q;
        out_user_q <= {cur_meta_q.exhausted, cur_meta_q.last_of_job, cur_meta_q.tag};
        out_last_q <= beat.beat == cur_meta_q.last_beat;
        out_keep_q <= beat.beat == cur_meta_q.last_beat ? keep_mask(cur_meta_q.bytes) : '1;
      end
    end
  end

  assign m_axis_llr_tdata_o = out_data_q;
  assign m_axis_llr_tkeep_o = out_keep_q;
  assign m_axis_llr_tdest_o = out_dest_q;
  assign m_axis_llr_tuser_o = out_user_q;
  assign m_axis_llr_tlast_o = out_last_q;
  assign m_axis_llr_tvalid_o = out_valid_q;

  // element events at the last beat, none for a tenant in reset
  assign out_done = out_valid_q && m_axis_llr_tready_i && out_last_q && !flush_i[out_dest_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= out_done;
    end
  end

  always_ff @(posedge clk) begin
    if (out_done) begin
      event_tenant_q    <= out_dest_q;
      event_tag_q       <= out_user_q[TagW-1:0];
      event_exhausted_q <= out_user_q[TagW+1];
    end
  end

  assign sent_valid_o     = event_valid_q;
  assign sent_tenant_o    = event_tenant_q;
  assign sent_tag_o       = event_tag_q;
  assign sent_exhausted_o = event_exhausted_q;

  // tenant still present in the output path
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      busy_o[t] = (out_valid_q && out_dest_q == spt_tenant_t'(t)) ||
          (pending && cur_tenant_q == spt_tenant_t'(t)) || pf_rd_b[t] || pf_rd_c[t];
    end
  end

endmodule

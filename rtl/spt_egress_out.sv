module spt_egress_out
  import spt_pkg::*;
  import spt_egress_pkg::*;
#(
    parameter int unsigned IndexW = RobW,
    parameter int unsigned AddrW  = TenantW + IndexW + BeatW
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush_i,

    input  logic        [NumTenants-1:0][IndexW-1:0] head_i,
    input  logic        [NumTenants-1:0]             head_done_i,
    output logic                                     retire_o,
    output spt_tenant_t                              retire_tenant_o,

    output logic                           data_rd_en_o,
    output logic      [         AddrW-1:0] data_rd_addr_o,
    input  logic      [      LlrDataW-1:0] data_rd_data_i,
    output logic                           meta_rd_en_o,
    output logic      [TenantW+IndexW-1:0] meta_rd_addr_o,
    input  egr_meta_t                      meta_rd_data_i,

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

  function automatic spt_tenant_t round_robin(logic [NumTenants-1:0] request, spt_tenant_t last);
    round_robin = last;
    for (int unsigned offset = NumTenants; offset >= 1; offset--) begin
      if (request[last+spt_tenant_t'(offset)]) begin
        round_robin = last + spt_tenant_t'(offset);
      end
    end
  endfunction

  function automatic logic [LlrKeepW-1:0] keep_mask(logic [ByteCountW-1:0] bytes);
    keep_mask = LlrKeepW'((17'd1 << bytes) - 17'd1);
  endfunction

  // The first two beats of every complete head are read ahead. A read returns two cycles after its
  // request because the request is registered next to the macros, so the second beat could not
  // follow the first one back to back if it were read only once the element is chosen.
  pf_state_e   [  NumTenants-1:0]                                  pf_state_q;
  logic        [  NumTenants-1:0][PrefetchBeats-1:0][LlrDataW-1:0] pf_data_q;
  egr_meta_t   [  NumTenants-1:0]                                  pf_meta_q;
  spt_tenant_t                                                     pf_last_q;
  logic        [  NumTenants-1:0]                                  pf_request;
  spt_tenant_t                                                     pf_pick;
  logic                                                            pf_second;
  logic                                                            pf_read;

  // element on the output
  spt_tenant_t                                                     cur_tenant_q;
  logic        [      IndexW-1:0]                                  cur_index_q;
  egr_meta_t                                                       cur_meta_q;
  logic        [       BeatW-1:0]                                  reads_left_q;
  logic        [       BeatW-1:0]                                  next_beat_q;
  logic                                                            second_held_q;
  spt_tenant_t                                                     sel_last_q;
  logic        [  NumTenants-1:0]                                  candidate;
  spt_tenant_t                                                     sel;
  logic                                                            select;
  logic                                                            pending;
  logic                                                            out_load;

  // stream reads of beats 2 and 3
  logic                                                            first_read;
  logic                                                            next_read;

  // reads in flight, request registered (b) and data returned (c)
  logic                                                            rd_valid_b;
  logic                                                            rd_stream_b;
  spt_tenant_t                                                     rd_tenant_b;
  logic        [       BeatW-1:0]                                  rd_beat_b;
  logic                                                            rd_valid_c;
  logic                                                            rd_stream_c;
  spt_tenant_t                                                     rd_tenant_c;
  logic        [       BeatW-1:0]                                  rd_beat_c;
  logic                                                            stream_valid;

  // beat fifo behind the output register
  egr_beat_t   [OutFifoDepth-1:0]                                  fifo_q;
  logic        [       FifoW-1:0]                                  fifo_rptr_q;
  logic        [       FifoW-1:0]                                  fifo_wptr_q;
  logic        [  FifoCountW-1:0]                                  fifo_count_q;
  logic                                                            fifo_push;
  logic                                                            fifo_pop;
  egr_beat_t                                                       stream_beat;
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

  // next element, round robin among complete heads with a ready consumer
  always_comb begin
    out_load = !out_valid_q || m_axis_llr_tready_i;
    stream_valid = rd_valid_c && rd_stream_c;
    pending = reads_left_q != '0 || second_held_q || (rd_valid_b && rd_stream_b) || stream_valid ||
        fifo_count_q != '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      candidate[t] = pf_state_q[t] == PfFull && llr_tenant_ready_i[t] && !flush_i[t];
      // the second beat of a new head waits until the held second beat of its tenant has left
      pf_request[t] = !flush_i[t] && ((pf_state_q[t] == PfEmpty && head_done_i[t]) ||
          (pf_state_q[t] == PfSecond && !(second_held_q && cur_tenant_q == spt_tenant_t'(t))));
    end
    sel     = round_robin(candidate, sel_last_q);
    select  = out_load && !pending && |candidate;
    pf_pick = round_robin(pf_request, pf_last_q);
  end

  // read port, element beats first
  always_comb begin
    first_read = select && pf_meta_q[sel].last_beat > BeatW'(PrefetchBeats - 1);
    next_read = reads_left_q != '0;
    pf_read = !first_read && !next_read && |pf_request;
    pf_second = pf_state_q[pf_pick] == PfSecond;
    data_rd_en_o = first_read || next_read || pf_read;
    meta_rd_en_o = pf_read && !pf_second;
    meta_rd_addr_o = {pf_pick, head_i[pf_pick]};
    if (first_read) begin
      data_rd_addr_o = {sel, head_i[sel], BeatW'(PrefetchBeats)};
    end else if (next_read) begin
      data_rd_addr_o = {cur_tenant_q, cur_index_q, next_beat_q};
    end else begin
      data_rd_addr_o = {pf_pick, head_i[pf_pick], BeatW'(pf_second)};
    end
  end

  assign retire_o        = select;
  assign retire_tenant_o = sel;

  // read tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_b  <= 1'b0;
      rd_stream_b <= 1'b0;
      rd_tenant_b <= '0;
      rd_beat_b   <= '0;
      rd_valid_c  <= 1'b0;
      rd_stream_c <= 1'b0;
      rd_tenant_c <= '0;
      rd_beat_c   <= '0;
    end else begin
      rd_valid_b <= data_rd_en_o;
      rd_valid_c <= rd_valid_b;
      if (data_rd_en_o) begin
        rd_stream_b <= first_read || next_read;
        rd_tenant_b <= data_rd_addr_o[AddrW-1-:TenantW];
        rd_beat_b   <= data_rd_addr_o[BeatW-1:0];
      end
      if (rd_valid_b) begin
        rd_stream_c <= rd_stream_b;
        rd_tenant_c <= rd_tenant_b;
        rd_beat_c   <= rd_beat_b;
      end
    end
  end

  // prefetch state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state_q <= {NumTenants{PfEmpty}};
      pf_last_q  <= '0;
    end else begin
      if (pf_read) begin
        pf_last_q <= pf_pick;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          pf_state_q[t] <= PfEmpty;
        end else if (select && sel == spt_tenant_t'(t)) begin
          pf_state_q[t] <= PfEmpty;
        end else if (pf_read && pf_pick == spt_tenant_t'(t)) begin
          pf_state_q[t] <= pf_second ? PfWait : PfSecond;
        end else if (rd_valid_c && !rd_stream_c && rd_tenant_c == spt_tenant_t'(t) &&
                     rd_beat_c == BeatW'(PrefetchBeats - 1) && pf_state_q[t] == PfWait) begin
          pf_state_q[t] <= PfFull;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_c && !rd_stream_c) begin
      pf_data_q[rd_tenant_c][rd_beat_c[0]] <= data_rd_data_i;
      if (rd_beat_c == '0) begin
        pf_meta_q[rd_tenant_c] <= meta_rd_data_i;
      end
    end
  end

  // element and stream read state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_last_q    <= '0;
      reads_left_q  <= '0;
      next_beat_q   <= '0;
      second_held_q <= 1'b0;
    end else begin
      if (select) begin
        sel_last_q    <= sel;
        reads_left_q  <= first_read ? pf_meta_q[sel].last_beat - BeatW'(PrefetchBeats) : '0;
        next_beat_q   <= BeatW'(PrefetchBeats + 1);
        second_held_q <= pf_meta_q[sel].last_beat != '0;
      end else begin
        if (next_read) begin
          reads_left_q <= reads_left_q - 1'b1;
          next_beat_q  <= next_beat_q + 1'b1;
        end
        if (second_take) begin
          second_held_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      cur_tenant_q <= sel;
      cur_index_q  <= head_i[sel];
      cur_meta_q   <= pf_meta_q[sel];
    end
  end

  // beat fifo, which holds at most beats 2 and 3 of the element on the output
  assign stream_beat = {rd_beat_c, data_rd_data_i};
  assign stream_take = out_load && !select;
  assign second_take = stream_take && second_held_q;
  assign fifo_pop    = stream_take && !second_held_q && fifo_count_q != '0;
  assign fifo_push   = stream_valid && !(stream_take && !second_held_q && fifo_count_q == '0);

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
      out_valid_q <= select || second_held_q || fifo_count_q != '0 || stream_valid;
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
      end else if (second_held_q || fifo_count_q != '0 || stream_valid) begin
        egr_beat_t beat;
        if (second_held_q) begin
          beat = {BeatW'(1), pf_data_q[cur_tenant_q][1]};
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
          (pending && cur_tenant_q == spt_tenant_t'(t)) ||
          (rd_valid_b && !rd_stream_b && rd_tenant_b == spt_tenant_t'(t)) ||
          (rd_valid_c && !rd_stream_c && rd_tenant_c == spt_tenant_t'(t));
    end
  end

endmodule

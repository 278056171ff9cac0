module spt_ingress_chan
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic           [NumTenants-1:0]                 en_i,
    input  logic           [NumTenants-1:0]                 flush_i,
    input  logic           [ ChanDataW-1:0]                 s_axis_chan_tdata_i,
    input  logic           [   InUserW-1:0]                 s_axis_chan_tuser_i,
    input  logic                                            s_axis_chan_tlast_i,
    input  logic                                            s_axis_chan_tvalid_i,
    output logic           [NumTenants-1:0]                 room_o,
    input  logic           [NumTenants-1:0]                 cur_valid_i,
    input  spt_tag_t       [NumTenants-1:0]                 cur_tag_i,
    input  spt_job_t       [NumTenants-1:0]                 cur_job_i,
    input  logic           [NumTenants-1:0]                 nxt_valid_i,
    input  spt_tag_t       [NumTenants-1:0]                 nxt_tag_i,
    input  spt_job_t       [NumTenants-1:0]                 nxt_job_i,
    input  spt_tag_t       [           1:0][NumTenants-1:0] other_pos_i,
    output logic           [NumTenants-1:0]                 close_o,
    output logic           [NumTenants-1:0]                 close_next_o,
    output logic           [           1:0]                 rec_valid_o,
    output spt_ing_rec_t   [           1:0]                 rec_o,
    output logic           [NumTenants-1:0]                 drop_o,
    output logic           [NumTenants-1:0][    CountW-1:0] live_count_o,
    output logic                                            cover_valid_o,
    output spt_ing_cover_t                                  cover_o,
    output logic           [NumTenants-1:0]                 ing_qrd_matrix_valid_o,
    output spt_matrix_id_t [NumTenants-1:0]                 ing_qrd_matrix_id_o,
    input  logic                                            qrd_ing_chan_rd_en_i,
    input  spt_tenant_t                                     qrd_ing_chan_rd_tenant_i,
    input  logic           [ ChanBeatW-1:0]                 qrd_ing_chan_rd_addr_i,
    output logic           [ ChanDataW-1:0]                 ing_qrd_chan_rd_data_o,
    input  logic           [NumTenants-1:0]                 qrd_ing_matrix_pop_i,
    output logic           [NumTenants-1:0]                 idle_o
);

  typedef struct packed {
    logic [ChanBeatW-1:0]   beat;
    logic                   started;
    logic [CountW-1:0]      remain;
    logic [CountW-1:0]      count;
    logic [GroupCountW-1:0] group;
  } chan_state_t;

  localparam chan_state_t Fresh = '{beat: '0, started: 1'b0, remain: '0, count: '0, group: '0};

  chan_state_t    [NumTenants-1:0]                      state_q;
  logic           [NumTenants-1:0]                      wr_buf_q;
  logic           [NumTenants-1:0]                      rd_buf_q;
  logic           [NumTenants-1:0][                1:0] occ_q;
  logic           [NumTenants-1:0]                      room_q;
  spt_matrix_id_t [NumTenants-1:0][ChanBufMatrices-1:0] id_q;

  // beat classification
  spt_tenant_t                                          beat_tenant;
  chan_state_t                                          state;
  chan_state_t                                          state_next;
  spt_ing_unit_t                                        outcome;
  // verilator lint_off UNUSEDSIGNAL
  // the stream reads only the counts of its job
  spt_job_t                                             job;
  // verilator lint_on UNUSEDSIGNAL
  spt_tag_t                                             job_tag;
  logic                                                 handle;
  logic                                                 cut;
  logic                                                 drop;
  logic                                                 take;
  logic                                                 complete;
  logic                                                 last_matrix;
  logic           [    CountW-1:0]                      remain;
  logic           [    CountW-1:0]                      count_next;
  logic                                                 closing;
  spt_fault_e                                           close_fault;

  // input register and tag check
  logic           [NumTenants-1:0]                      in_start;
  // verilator lint_off UNUSEDSIGNAL
  // the tag and the enable are judged in the input stage
  spt_ing_beat_t                                        beat;
  // verilator lint_on UNUSEDSIGNAL
  logic           [ ChanDataW-1:0]                      beat_data;
  logic                                                 beat_drop;
  spt_ing_rec_t                                         cut_rec;

  spt_ingress_input #(
      .DataW(ChanDataW)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .en_i           (en_i),
      .flush_i        (flush_i),
      .room_i         (room_q),
      .s_axis_tdata_i (s_axis_chan_tdata_i),
      .s_axis_tuser_i (s_axis_chan_tuser_i),
      .s_axis_tlast_i (s_axis_chan_tlast_i),
      .s_axis_tvalid_i(s_axis_chan_tvalid_i),
      .cur_valid_i    (cur_valid_i),
      .cur_tag_i      (cur_tag_i),
      .cur_job_i      (cur_job_i),
      .nxt_valid_i    (nxt_valid_i),
      .nxt_tag_i      (nxt_tag_i),
      .nxt_job_i      (nxt_job_i),
      .other_pos_i    (other_pos_i),
      .cut_count_i    (state_q[beat_tenant].count),
      .start_o        (in_start),
      .beat_o         (beat),
      .beat_data_o    (beat_data),
      .handle_o       (handle),
      .cut_o          (cut),
      .drop_o         (beat_drop),
      .job_o          (job),
      .job_tag_o      (job_tag),
      .cut_rec_o      (cut_rec)
  );

  assign beat_tenant = beat.tenant;

  // other streams that had closed the job before this beat
  logic [RankW-1:0] job_rank;

  assign job_rank = close_rank(
      job_tag, other_pos_i[0][beat_tenant], other_pos_i[1][beat_tenant], 1'b1
  );

  always_comb begin
    state = state_q[beat_tenant];
    rec_valid_o = '0;
    rec_o = '0;
    if (cut) begin
      rec_valid_o[0] = 1'b1;
      rec_o[0] = cut_rec;
      state = Fresh;
    end

    // the matrix that reaches the element count is the job's last
    remain = state.started ? state.remain : CountW'(job.desc.elems);
    last_matrix = remain <= CountW'(job.desc.group);
    complete = state.beat[2:0] == 3'd7 &&
        {1'b0, state.beat[ChanBeatW-1:3]} + 1'b1 == job.desc.layers;
    count_next = last_matrix ? CountW'(job.desc.elems) : state.count + CountW'(job.desc.group);

    outcome = unit_close(handle, state.beat == '0, beat.room, complete, last_matrix, beat.last);
    drop = beat_drop || outcome.overrun;
    take = outcome.take;
    closing = outcome.closing;
    close_fault = outcome.fault;

    state_next = state;
    if (take) begin
      state_next.beat = complete ? '0 : state.beat + 1'b1;
      if (complete) begin
        state_next.started = 1'b1;
        state_next.remain  = remain - CountW'(job.desc.group);
        state_next.count   = count_next;
        state_next.group   = state.group + 1'b1;
      end
    end

    cover_valid_o = take && complete;
    cover_o = '{
        apri: job.desc.apri,
        tenant: beat_tenant,
        tag: job_tag,
        count_old: state.count,
        count_new: count_next
    };

    if (closing) begin
      rec_valid_o[cut] = 1'b1;
      rec_o[cut] = '{
          tenant: beat_tenant,
          tag: job_tag,
          fault: close_fault,
          rank: job_rank,
          count: state_next.count
      };
      state_next = Fresh;
    end
  end

  always_comb begin
    close_o = '0;
    close_next_o = '0;
    drop_o = '0;
    close_o[beat_tenant] = cut || closing;
    close_next_o[beat_tenant] = cut && closing;
    drop_o[beat_tenant] = drop;
  end

  // channel buffer
  spt_ram_1r1w #(
      .Depth(NumTenants * ChanBufMatrices * 64),
      .Width(ChanDataW)
  ) u_chan_ram (
      .clk(clk),
      .wen_i(take),
      .waddr_i({beat_tenant, wr_buf_q[beat_tenant], state.beat}),
      .wdata_i(beat_data),
      .ren_i(qrd_ing_chan_rd_en_i),
      .raddr_i({
        qrd_ing_chan_rd_tenant_i, rd_buf_q[qrd_ing_chan_rd_tenant_i], qrd_ing_chan_rd_addr_i
      }),
      .rdata_o(ing_qrd_chan_rd_data_o)
  );

  always_ff @(posedge clk) begin
    if (take && complete) begin
      id_q[beat_tenant][wr_buf_q[beat_tenant]] <= '{tag: job_tag, group: state.group};
    end
  end

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic       here;
    logic       pop;
    logic [1:0] occ_next;
    logic       partial_next;

    assign here = beat_tenant == spt_tenant_t'(t);
    assign pop = qrd_ing_matrix_pop_i[t] && occ_q[t] != '0 && !flush_i[t];
    assign occ_next = occ_q[t] + 2'(here && take && complete) - 2'(pop);
    assign partial_next = here && handle ? state_next.beat != '0 : state_q[t].beat != '0;

    spt_ingress_room #(
        .OccW ($bits(occ_next)),
        .Depth(ChanBufMatrices)
    ) u_room (
        .clk           (clk),
        .rst_n         (rst_n),
        .en_i          (en_i[t]),
        .flush_i       (flush_i[t]),
        .start_i       (in_start[t]),
        .occ_next_i    (occ_next),
        .partial_next_i(partial_next),
        .room_o        (room_q[t])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[t]  <= Fresh;
        wr_buf_q[t] <= 1'b0;
        rd_buf_q[t] <= 1'b0;
        occ_q[t]    <= '0;
      end else if (flush_i[t]) begin
        state_q[t]  <= Fresh;
        wr_buf_q[t] <= 1'b0;
        rd_buf_q[t] <= 1'b0;
        occ_q[t]    <= '0;
      end else begin
        if (here && handle) begin
          state_q[t] <= state_next;
        end
        if (here && take && complete) begin
          wr_buf_q[t] <= !wr_buf_q[t];
        end
        if (pop) begin
          rd_buf_q[t] <= !rd_buf_q[t];
        end
        occ_q[t] <= occ_next;
      end
    end

    assign live_count_o[t] = state_q[t].count;
    assign ing_qrd_matrix_valid_o[t] = occ_q[t] != '0 && !flush_i[t];
    assign ing_qrd_matrix_id_o[t] = id_q[t][rd_buf_q[t]];
    assign idle_o[t] = occ_q[t] == '0 && state_q[t].beat == '0;

  end

  assign room_o = room_q;

endmodule

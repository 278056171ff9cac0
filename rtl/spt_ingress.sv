module spt_ingress
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the ingress reads only the enables and flushes, and each build leaves the other's ports open
    input  spt_cfg_t                                        cfg_i,
    input  logic           [  AntDataW-1:0]                 s_axis_ant_tdata_i,
    input  logic           [   InUserW-1:0]                 s_axis_ant_tuser_i,
    input  logic                                            s_axis_ant_tlast_i,
    input  logic                                            s_axis_ant_tvalid_i,
    output logic           [NumTenants-1:0]                 ant_room_o,
    input  logic           [ ChanDataW-1:0]                 s_axis_chan_tdata_i,
    input  logic           [   InUserW-1:0]                 s_axis_chan_tuser_i,
    input  logic                                            s_axis_chan_tlast_i,
    input  logic                                            s_axis_chan_tvalid_i,
    output logic           [NumTenants-1:0]                 chan_room_o,
    input  logic           [   FeDataW-1:0]                 s_axis_fe_tdata_i,
    input  logic           [   InUserW-1:0]                 s_axis_fe_tuser_i,
    input  logic                                            s_axis_fe_tlast_i,
    input  logic                                            s_axis_fe_tvalid_i,
    output logic           [NumTenants-1:0]                 fe_room_o,
    input  logic           [ ApriDataW-1:0]                 s_axis_apri_tdata_i,
    input  logic           [   InUserW-1:0]                 s_axis_apri_tuser_i,
    input  logic                                            s_axis_apri_tlast_i,
    input  logic                                            s_axis_apri_tvalid_i,
    output logic           [NumTenants-1:0]                 apri_room_o,
    output logic                                            ing_desc_rd_req_o,
    output spt_tenant_t                                     ing_desc_rd_tenant_o,
    output spt_tag_t                                        ing_desc_rd_tag_o,
    input  logic                                            desc_ing_rd_gnt_i,
    input  logic                                            desc_ing_rd_valid_i,
    input  spt_job_t                                        desc_ing_rd_job_i,
    input  logic           [NumTenants-1:0][      TagW-1:0] desc_ing_next_tag_i,
    input  logic           [NumTenants-1:0][QueueDepth-1:0] desc_ing_malformed_i,
    input  logic           [NumTenants-1:0][QueueDepth-1:0] desc_ing_apri_i,
    output logic                                            ing_desc_close_valid_o,
    output spt_close_t                                      ing_desc_close_o,
    output spt_elems_t     [NumTenants-1:0]                 ing_csr_elem_in_o,
    output logic           [NumTenants-1:0][           1:0] ing_csr_drop_o,
    output logic           [NumTenants-1:0]                 ing_csr_apri_in_o,
    output logic           [NumTenants-1:0]                 ing_csr_apri_drop_o,
    output logic           [NumTenants-1:0]                 ing_qrd_matrix_valid_o,
    output spt_matrix_id_t [NumTenants-1:0]                 ing_qrd_matrix_id_o,
    input  logic                                            qrd_ing_chan_rd_en_i,
    input  spt_tenant_t                                     qrd_ing_chan_rd_tenant_i,
    input  logic           [ ChanBeatW-1:0]                 qrd_ing_chan_rd_addr_i,
    output logic           [ ChanDataW-1:0]                 ing_qrd_chan_rd_data_o,
    input  logic           [NumTenants-1:0]                 qrd_ing_matrix_pop_i,
    output logic           [NumTenants-1:0]                 ing_ant_discard_o,
    output logic           [NumTenants-1:0]                 ing_rot_elem_valid_o,
    output spt_ing_elem_t  [NumTenants-1:0]                 ing_rot_elem_o,
    input  logic                                            rot_ing_ant_rd_en_i,
    input  spt_tenant_t                                     rot_ing_ant_rd_tenant_i,
    input  logic           [           1:0]                 rot_ing_ant_rd_beat_i,
    output logic           [  AntDataW-1:0]                 ing_rot_ant_rd_data_o,
    output logic           [     ApriW-1:0]                 ing_rot_apri_rd_data_o,
    input  logic           [NumTenants-1:0]                 rot_ing_elem_pop_i,
    output spt_tag_t       [NumTenants-1:0]                 ing_rot_done_tag_o,
    output logic                                            ing_sto_slot_wr_en_o,
    output spt_tenant_t                                     ing_sto_slot_wr_tenant_o,
    output logic           [    RSlotW-1:0]                 ing_sto_slot_wr_slot_o,
    output logic           [           3:0]                 ing_sto_slot_wr_beat_o,
    output logic           [ SlotDataW-1:0]                 ing_sto_slot_wr_data_o,
    output logic                                            ing_sto_slot_commit_o,
    output spt_tenant_t                                     ing_sto_slot_commit_tenant_o,
    output spt_slot_meta_t                                  ing_sto_slot_commit_meta_o,
    input  logic           [NumTenants-1:0]                 sto_slot_avail_i,
    input  logic           [NumTenants-1:0][    RSlotW-1:0] sto_slot_next_i,
    output logic                                            ing_sto_vec_valid_o,
    output spt_tenant_t                                     ing_sto_vec_tenant_o,
    output spt_vec_entry_t                                  ing_sto_vec_entry_o,
    output logic           [     ApriW-1:0]                 ing_sto_vec_apri_o,
    input  logic           [NumTenants-1:0]                 sto_vec_pop_i,
    output logic           [NumTenants-1:0]                 ing_fe_record_done_o,
    output logic           [NumTenants-1:0]                 ing_apri_release_o,
    // verilator lint_on UNUSEDSIGNAL
    output logic           [NumTenants-1:0]                 ing_csr_flush_done_o
);

  // the a-priori stream comes last, after the antenna and channel or the front-end stream
  localparam int unsigned Streams = Reduced ? 2 : 3;
  localparam int unsigned ApriStream = Streams - 1;

  logic [NumTenants-1:0] flush;
  logic [NumTenants-1:0] enabled;

  assign flush   = cfg_i.tenant_flush;
  assign enabled = cfg_i.tenant_en;

  // job bookkeeping shared by the streams
  spt_tag_t     [NumTenants-1:0]                 next_tag;
  logic                                          learn_valid;
  spt_tenant_t                                   learn_tenant;
  spt_tag_t                                      learn_tag;
  logic                                          learn_malformed;
  spt_job_t                                      learn_job;
  logic         [   Streams-1:0][           1:0] rec_valid;
  spt_ing_rec_t [   Streams-1:0][           1:0] rec;
  // verilator lint_off UNUSEDSIGNAL
  // the front-end build has no channel lookup
  spt_tag_t     [   Streams-1:0][NumTenants-1:0] closed_pos;
  logic         [NumTenants-1:0]                 lookup_req;
  spt_tag_t     [NumTenants-1:0]                 lookup_tag;
  logic         [NumTenants-1:0]                 lookup_take;
  logic                                          lookup_valid;
  spt_tenant_t                                   lookup_tenant;
  spt_tag_t                                      lookup_ret_tag;
  logic         [    CountW-1:0]                 lookup_count;
  // verilator lint_on UNUSEDSIGNAL
  logic         [NumTenants-1:0]                 jobs_idle;

  // per-stream job tracking
  logic         [   Streams-1:0][NumTenants-1:0] close;
  logic         [   Streams-1:0][NumTenants-1:0] close_next;
  logic         [   Streams-1:0][NumTenants-1:0] cur_valid;
  spt_tag_t     [   Streams-1:0][NumTenants-1:0] cur_tag;
  spt_job_t     [   Streams-1:0][NumTenants-1:0] cur_job;
  logic         [   Streams-1:0][NumTenants-1:0] nxt_valid;
  spt_tag_t     [   Streams-1:0][NumTenants-1:0] nxt_tag;
  spt_job_t     [   Streams-1:0][NumTenants-1:0] nxt_job;
  spt_tag_t     [   Streams-1:0][NumTenants-1:0] pos;
  logic         [   Streams-1:0][NumTenants-1:0] track_busy;

  spt_ingress_jobs #(
      .Streams(Streams)
  ) u_jobs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush_i               (flush),
      .desc_ing_next_tag_i   (desc_ing_next_tag_i),
      .desc_ing_malformed_i  (desc_ing_malformed_i),
      .desc_ing_apri_i       (desc_ing_apri_i),
      .next_tag_o            (next_tag),
      .learn_valid_o         (learn_valid),
      .learn_tenant_o        (learn_tenant),
      .learn_tag_o           (learn_tag),
      .learn_malformed_o     (learn_malformed),
      .learn_job_o           (learn_job),
      .ing_desc_rd_req_o     (ing_desc_rd_req_o),
      .ing_desc_rd_tenant_o  (ing_desc_rd_tenant_o),
      .ing_desc_rd_tag_o     (ing_desc_rd_tag_o),
      .desc_ing_rd_gnt_i     (desc_ing_rd_gnt_i),
      .desc_ing_rd_valid_i   (desc_ing_rd_valid_i),
      .desc_ing_rd_job_i     (desc_ing_rd_job_i),
      .rec_valid_i           (rec_valid),
      .rec_i                 (rec),
      .closed_pos_o          (closed_pos),
      .lookup_req_i          (lookup_req),
      .lookup_tag_i          (lookup_tag),
      .lookup_take_o         (lookup_take),
      .lookup_valid_o        (lookup_valid),
      .lookup_tenant_o       (lookup_tenant),
      .lookup_tag_o          (lookup_ret_tag),
      .lookup_count_o        (lookup_count),
      .ing_desc_close_valid_o(ing_desc_close_valid_o),
      .ing_desc_close_o      (ing_desc_close_o),
      .idle_o                (jobs_idle)
  );

  // The a-priori stream carries flagged jobs only, and the front-end stream keeps the whole job
  // for its group records.
  for (genvar s = 0; s < Streams; s++) begin : gen_track
    spt_ingress_track #(
        .FlaggedOnly(s == ApriStream),
        .FullJob    (Reduced && s == 0)
    ) u_track (
        .clk              (clk),
        .rst_n            (rst_n),
        .flush_i          (flush),
        .next_tag_i       (next_tag),
        .learn_valid_i    (learn_valid),
        .learn_tenant_i   (learn_tenant),
        .learn_tag_i      (learn_tag),
        .learn_malformed_i(learn_malformed),
        .learn_job_i      (learn_job),
        .close_i          (close[s]),
        .close_next_i     (close_next[s]),
        .cur_valid_o      (cur_valid[s]),
        .cur_tag_o        (cur_tag[s]),
        .cur_job_o        (cur_job[s]),
        .nxt_valid_o      (nxt_valid[s]),
        .nxt_tag_o        (nxt_tag[s]),
        .nxt_job_o        (nxt_job[s]),
        .pos_o            (pos[s]),
        .busy_o           (track_busy[s])
    );
  end

  logic               [NumTenants-1:0]                 stream_idle;
  spt_elems_t         [NumTenants-1:0]                 elem_in;

  // a-priori stream, the same in both builds
  logic               [NumTenants-1:0]                 apri_room;
  logic               [NumTenants-1:0]                 apri_take;
  logic               [NumTenants-1:0]                 apri_drop;
  logic               [NumTenants-1:0]                 apri_idle;
  spt_tag_t           [           1:0][NumTenants-1:0] apri_other_pos;
  spt_tag_t           [NumTenants-1:0]                 apri_front_tag;
  spt_tag_t           [NumTenants-1:0]                 apri_cons_tag;
  logic               [NumTenants-1:0][ElemCountW-1:0] apri_cons_index;
  logic               [NumTenants-1:0]                 apri_consume;
  logic               [NumTenants-1:0][  ApriOccW-1:0] apri_pend;
  spt_ing_apri_meta_t [NumTenants-1:0]                 apri_head_meta;
  logic                                                apri_rd_en;
  spt_tenant_t                                         apri_rd_tenant;
  logic                                                apri_rd_keep;
  logic               [     ApriW-1:0]                 apri_rd_data;
  spt_tenant_t                                         apri_query_tenant;
  spt_ing_apri_meta_t                                  apri_query_meta;
  // verilator lint_off UNUSEDSIGNAL
  // only the front-end bit reads the unit counts, and only the antenna buffer the written units
  logic               [NumTenants-1:0]                 apri_front_closed_next;
  logic               [NumTenants-1:0][    CountW-1:0] apri_front_units_next;
  spt_ing_apri_meta_t [NumTenants-1:0]                 apri_next_meta;
  logic                                                apri_unit_valid;
  spt_tenant_t                                         apri_unit_tenant;
  spt_ing_apri_meta_t                                  apri_unit_meta;
  logic                                                apri_query_hit;
  // verilator lint_on UNUSEDSIGNAL

  spt_ingress_apri #(
      .Reduced(Reduced)
  ) u_apri (
      .clk                 (clk),
      .rst_n               (rst_n),
      .en_i                (enabled),
      .flush_i             (flush),
      .s_axis_apri_tdata_i (s_axis_apri_tdata_i),
      .s_axis_apri_tuser_i (s_axis_apri_tuser_i),
      .s_axis_apri_tlast_i (s_axis_apri_tlast_i),
      .s_axis_apri_tvalid_i(s_axis_apri_tvalid_i),
      .room_o              (apri_room),
      .cur_valid_i         (cur_valid[ApriStream]),
      .cur_tag_i           (cur_tag[ApriStream]),
      .cur_job_i           (cur_job[ApriStream]),
      .nxt_valid_i         (nxt_valid[ApriStream]),
      .nxt_tag_i           (nxt_tag[ApriStream]),
      .nxt_job_i           (nxt_job[ApriStream]),
      .pos_i               (pos[ApriStream]),
      .other_pos_i         (apri_other_pos),
      .close_o             (close[ApriStream]),
      .close_next_o        (close_next[ApriStream]),
      .rec_valid_o         (rec_valid[ApriStream]),
      .rec_o               (rec[ApriStream]),
      .take_o              (apri_take),
      .drop_o              (apri_drop),
      .front_tag_i         (apri_front_tag),
      .front_closed_next_o (apri_front_closed_next),
      .front_units_next_o  (apri_front_units_next),
      .cons_tag_i          (apri_cons_tag),
      .cons_index_i        (apri_cons_index),
      .consume_i           (apri_consume),
      .pend_o              (apri_pend),
      .head_meta_o         (apri_head_meta),
      .next_meta_o         (apri_next_meta),
      .unit_valid_o        (apri_unit_valid),
      .unit_tenant_o       (apri_unit_tenant),
      .unit_meta_o         (apri_unit_meta),
      .query_tenant_i      (apri_query_tenant),
      .query_meta_i        (apri_query_meta),
      .query_hit_o         (apri_query_hit),
      .rd_en_i             (apri_rd_en),
      .rd_tenant_i         (apri_rd_tenant),
      .rd_keep_i           (apri_rd_keep),
      .rd_data_o           (apri_rd_data),
      .release_o           (ing_apri_release_o),
      .idle_o              (apri_idle)
  );

  assign apri_room_o = apri_room;

  if (!Reduced) begin : gen_array

    logic [NumTenants-1:0] ant_room;
    logic [NumTenants-1:0] chan_room;
    logic [NumTenants-1:0] ant_drop;
    logic [NumTenants-1:0] chan_drop;
    logic [NumTenants-1:0] ant_idle;
    logic [NumTenants-1:0] chan_idle;
    logic [NumTenants-1:0][CountW-1:0] chan_live_count;
    logic chan_cover_valid;
    spt_ing_cover_t chan_cover;

    spt_ingress_ant u_ant (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .en_i                   (enabled),
        .flush_i                (flush),
        .s_axis_ant_tdata_i     (s_axis_ant_tdata_i),
        .s_axis_ant_tuser_i     (s_axis_ant_tuser_i),
        .s_axis_ant_tlast_i     (s_axis_ant_tlast_i),
        .s_axis_ant_tvalid_i    (s_axis_ant_tvalid_i),
        .room_o                 (ant_room),
        .cur_valid_i            (cur_valid[0]),
        .cur_tag_i              (cur_tag[0]),
        .cur_job_i              (cur_job[0]),
        .nxt_valid_i            (nxt_valid[0]),
        .nxt_tag_i              (nxt_tag[0]),
        .nxt_job_i              (nxt_job[0]),
        .pos_i                  (pos[0]),
        .other_pos_i            ({pos[ApriStream], pos[1]}),
        .close_o                (close[0]),
        .close_next_o           (close_next[0]),
        .rec_valid_o            (rec_valid[0]),
        .rec_o                  (rec[0]),
        .drop_o                 (ant_drop),
        .chan_live_valid_i      (cur_valid[1]),
        .chan_live_tag_i        (cur_tag[1]),
        .chan_live_count_i      (chan_live_count),
        .chan_closed_pos_i      (closed_pos[1]),
        .chan_rec_valid_i       (rec_valid[1][0]),
        .chan_rec_i             (rec[1][0]),
        .chan_cover_valid_i     (chan_cover_valid),
        .chan_cover_i           (chan_cover),
        .lookup_req_o           (lookup_req),
        .lookup_tag_o           (lookup_tag),
        .lookup_take_i          (lookup_take),
        .lookup_valid_i         (lookup_valid),
        .lookup_tenant_i        (lookup_tenant),
        .lookup_tag_i           (lookup_ret_tag),
        .lookup_count_i         (lookup_count),
        .ing_rot_elem_valid_o   (ing_rot_elem_valid_o),
        .ing_rot_elem_o         (ing_rot_elem_o),
        .rot_ing_ant_rd_en_i    (rot_ing_ant_rd_en_i),
        .rot_ing_ant_rd_tenant_i(rot_ing_ant_rd_tenant_i),
        .rot_ing_ant_rd_beat_i  (rot_ing_ant_rd_beat_i),
        .ing_rot_ant_rd_data_o  (ing_rot_ant_rd_data_o),
        .rot_ing_elem_pop_i     (rot_ing_elem_pop_i),
        .ing_rot_done_tag_o     (ing_rot_done_tag_o),
        .elem_in_o              (elem_in),
        .discard_o              (ing_ant_discard_o),
        .apri_pos_i             (pos[ApriStream]),
        .apri_pend_i            (apri_pend),
        .apri_head_meta_i       (apri_head_meta),
        .apri_next_meta_i       (apri_next_meta),
        .apri_unit_valid_i      (apri_unit_valid),
        .apri_unit_tenant_i     (apri_unit_tenant),
        .apri_unit_meta_i       (apri_unit_meta),
        .apri_query_tenant_o    (apri_query_tenant),
        .apri_query_meta_o      (apri_query_meta),
        .apri_query_hit_i       (apri_query_hit),
        .apri_cons_tag_o        (apri_cons_tag),
        .apri_cons_index_o      (apri_cons_index),
        .apri_consume_o         (apri_consume),
        .apri_rd_en_o           (apri_rd_en),
        .apri_rd_tenant_o       (apri_rd_tenant),
        .apri_rd_keep_o         (apri_rd_keep),
        .idle_o                 (ant_idle)
    );

    spt_ingress_chan u_chan (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .en_i                    (enabled),
        .flush_i                 (flush),
        .s_axis_chan_tdata_i     (s_axis_chan_tdata_i),
        .s_axis_chan_tuser_i     (s_axis_chan_tuser_i),
        .s_axis_chan_tlast_i     (s_axis_chan_tlast_i),
        .s_axis_chan_tvalid_i    (s_axis_chan_tvalid_i),
        .room_o                  (chan_room),
        .cur_valid_i             (cur_valid[1]),
        .cur_tag_i               (cur_tag[1]),
        .cur_job_i               (cur_job[1]),
        .nxt_valid_i             (nxt_valid[1]),
        .nxt_tag_i               (nxt_tag[1]),
        .nxt_job_i               (nxt_job[1]),
        .other_pos_i             ({pos[ApriStream], pos[0]}),
        .close_o                 (close[1]),
        .close_next_o            (close_next[1]),
        .rec_valid_o             (rec_valid[1]),
        .rec_o                   (rec[1]),
        .drop_o                  (chan_drop),
        .live_count_o            (chan_live_count),
        .cover_valid_o           (chan_cover_valid),
        .cover_o                 (chan_cover),
        .ing_qrd_matrix_valid_o  (ing_qrd_matrix_valid_o),
        .ing_qrd_matrix_id_o     (ing_qrd_matrix_id_o),
        .qrd_ing_chan_rd_en_i    (qrd_ing_chan_rd_en_i),
        .qrd_ing_chan_rd_tenant_i(qrd_ing_chan_rd_tenant_i),
        .qrd_ing_chan_rd_addr_i  (qrd_ing_chan_rd_addr_i),
        .ing_qrd_chan_rd_data_o  (ing_qrd_chan_rd_data_o),
        .qrd_ing_matrix_pop_i    (qrd_ing_matrix_pop_i),
        .idle_o                  (chan_idle)
    );

    assign ant_room_o  = ant_room;
    assign chan_room_o = chan_room;
    assign fe_room_o   = '0;

    // Every stream judges a beat from its input register, in the cycle after its arrival, so the
    // counter events go to spt_csr without a register and a beat is counted in that cycle.
    for (genvar t = 0; t < NumTenants; t++) begin : gen_drop
      assign ing_csr_drop_o[t] = 2'(ant_drop[t]) + 2'(chan_drop[t]) + 2'(apri_drop[t]);
    end
    assign ing_csr_apri_in_o            = apri_take;
    assign ing_csr_apri_drop_o          = apri_drop;
    assign stream_idle                  = ant_idle & chan_idle;
    assign apri_other_pos               = {pos[1], pos[0]};
    assign apri_front_tag               = '0;
    assign ing_rot_apri_rd_data_o       = apri_rd_data;
    assign ing_sto_vec_apri_o           = '0;

    assign ing_sto_slot_wr_en_o         = 1'b0;
    assign ing_sto_slot_wr_tenant_o     = '0;
    assign ing_sto_slot_wr_slot_o       = '0;
    assign ing_sto_slot_wr_beat_o       = '0;
    assign ing_sto_slot_wr_data_o       = '0;
    assign ing_sto_slot_commit_o        = 1'b0;
    assign ing_sto_slot_commit_tenant_o = '0;
    assign ing_sto_slot_commit_meta_o   = '0;
    assign ing_sto_vec_valid_o          = 1'b0;
    assign ing_sto_vec_tenant_o         = '0;
    assign ing_sto_vec_entry_o          = '0;
    assign ing_fe_record_done_o         = '0;

  end else begin : gen_reduced

    logic [NumTenants-1:0] fe_room;
    logic [NumTenants-1:0] fe_drop;
    logic [NumTenants-1:0] fe_idle;
    logic [NumTenants-1:0] fe_elem_in;
    logic [NumTenants-1:0] rec_idle;
    logic row_wr_en;
    spt_tenant_t row_wr_tenant;
    logic [LayerW-1:0] row_wr_row;
    logic [FeDataW-1:0] row_wr_data;
    logic [NumTenants-1:0] record_req;
    logic [NumTenants-1:0] record_cancel;
    logic [NumTenants-1:0][MaxLayers-1:0][LayerW-1:0] record_perm;
    logic [NumTenants-1:0][NvarW-1:0] record_weight;
    logic [NumTenants-1:0] record_done;
    logic [RSlotW-1:0] record_slot;

    spt_ingress_fe u_fe (
        .clk                 (clk),
        .rst_n               (rst_n),
        .en_i                (enabled),
        .flush_i             (flush),
        .s_axis_fe_tdata_i   (s_axis_fe_tdata_i),
        .s_axis_fe_tuser_i   (s_axis_fe_tuser_i),
        .s_axis_fe_tlast_i   (s_axis_fe_tlast_i),
        .s_axis_fe_tvalid_i  (s_axis_fe_tvalid_i),
        .room_o              (fe_room),
        .cur_valid_i         (cur_valid[0]),
        .cur_tag_i           (cur_tag[0]),
        .cur_job_i           (cur_job[0]),
        .nxt_valid_i         (nxt_valid[0]),
        .nxt_tag_i           (nxt_tag[0]),
        .nxt_job_i           (nxt_job[0]),
        .close_o             (close[0]),
        .close_next_o        (close_next[0]),
        .rec_valid_o         (rec_valid[0]),
        .rec_o               (rec[0]),
        .drop_o              (fe_drop),
        .elem_in_o           (fe_elem_in),
        .row_wr_en_o         (row_wr_en),
        .row_wr_tenant_o     (row_wr_tenant),
        .row_wr_row_o        (row_wr_row),
        .row_wr_data_o       (row_wr_data),
        .record_req_o        (record_req),
        .record_cancel_o     (record_cancel),
        .record_perm_o       (record_perm),
        .record_weight_o     (record_weight),
        .record_done_i       (record_done),
        .record_slot_i       (record_slot),
        .sto_slot_avail_i    (sto_slot_avail_i),
        .ing_sto_vec_valid_o (ing_sto_vec_valid_o),
        .ing_sto_vec_tenant_o(ing_sto_vec_tenant_o),
        .ing_sto_vec_entry_o (ing_sto_vec_entry_o),
        .sto_vec_pop_i       (sto_vec_pop_i),
        .apri_pos_i          (pos[ApriStream]),
        .apri_closed_next_i  (apri_front_closed_next),
        .apri_units_next_i   (apri_front_units_next),
        .apri_pend_i         (apri_pend),
        .apri_head_meta_i    (apri_head_meta),
        .apri_cons_index_o   (apri_cons_index),
        .apri_consume_o      (apri_consume),
        .apri_rd_en_o        (apri_rd_en),
        .apri_rd_tenant_o    (apri_rd_tenant),
        .idle_o              (fe_idle)
    );

    spt_ingress_rec u_rec (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .row_wr_en_i                 (row_wr_en),
        .row_wr_tenant_i             (row_wr_tenant),
        .row_wr_row_i                (row_wr_row),
        .row_wr_data_i               (row_wr_data),
        .record_req_i                (record_req),
        .record_cancel_i             (record_cancel),
        .record_perm_i               (record_perm),
        .record_weight_i             (record_weight),
        .cur_tag_i                   (cur_tag[0]),
        .cur_job_i                   (cur_job[0]),
        .record_done_o               (record_done),
        .record_slot_o               (record_slot),
        .sto_slot_next_i             (sto_slot_next_i),
        .ing_sto_slot_wr_en_o        (ing_sto_slot_wr_en_o),
        .ing_sto_slot_wr_tenant_o    (ing_sto_slot_wr_tenant_o),
        .ing_sto_slot_wr_slot_o      (ing_sto_slot_wr_slot_o),
        .ing_sto_slot_wr_beat_o      (ing_sto_slot_wr_beat_o),
        .ing_sto_slot_wr_data_o      (ing_sto_slot_wr_data_o),
        .ing_sto_slot_commit_o       (ing_sto_slot_commit_o),
        .ing_sto_slot_commit_tenant_o(ing_sto_slot_commit_tenant_o),
        .ing_sto_slot_commit_meta_o  (ing_sto_slot_commit_meta_o),
        .idle_o                      (rec_idle)
    );

    // the front end has no other stream, so each close is complete at once
    assign lookup_req           = '0;
    assign lookup_tag           = '0;

    assign fe_room_o            = fe_room;
    assign ant_room_o           = '0;
    assign chan_room_o          = '0;
    assign ing_fe_record_done_o = record_done & ~flush;
    assign ing_ant_discard_o    = '0;

    for (genvar t = 0; t < NumTenants; t++) begin : gen_elem_in
      assign elem_in[t] = spt_elems_t'(fe_elem_in[t]);
    end

    // every stream judges a beat in its arrival cycle, so a beat is counted in the next cycle
    logic [NumTenants-1:0][1:0] drop_q;
    logic [NumTenants-1:0] apri_take_q;
    logic [NumTenants-1:0] apri_drop_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q      <= '0;
        apri_take_q <= '0;
        apri_drop_q <= '0;
      end else begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          drop_q[t] <= 2'(fe_drop[t]) + 2'(apri_drop[t]);
        end
        apri_take_q <= apri_take;
        apri_drop_q <= apri_drop;
      end
    end

    assign ing_csr_drop_o         = drop_q;
    assign ing_csr_apri_in_o      = apri_take_q;
    assign ing_csr_apri_drop_o    = apri_drop_q;
    assign stream_idle            = fe_idle & rec_idle;

    // a front-end vector takes its a-priori unit when it is taken
    assign apri_other_pos         = {pos[0], pos[0]};
    assign apri_front_tag         = cur_tag[0];
    assign apri_cons_tag          = pos[0];
    assign apri_rd_keep           = 1'b1;
    assign apri_query_tenant      = '0;
    assign apri_query_meta        = '0;
    assign ing_sto_vec_apri_o     = apri_rd_data;
    assign ing_rot_apri_rd_data_o = '0;

    assign ing_qrd_matrix_valid_o = '0;
    assign ing_qrd_matrix_id_o    = '0;
    assign ing_qrd_chan_rd_data_o = '0;
    assign ing_rot_elem_valid_o   = '0;
    assign ing_rot_elem_o         = '0;
    assign ing_rot_ant_rd_data_o  = '0;
    assign ing_rot_done_tag_o     = '0;

  end

  // counter events and flush completion
  logic [NumTenants-1:0] flush_done_q;
  spt_elems_t [NumTenants-1:0] elem_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= '0;
      elem_in_q    <= '0;
    end else begin
      elem_in_q <= elem_in;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic busy;
        busy = 1'b0;
        for (int unsigned s = 0; s < Streams; s++) begin
          busy |= track_busy[s][t];
        end
        flush_done_q[t] <= flush[t] && !busy && jobs_idle[t] && stream_idle[t] && apri_idle[t];
      end
    end
  end

  assign ing_csr_elem_in_o    = elem_in_q;
  assign ing_csr_flush_done_o = flush_done_q;

endmodule

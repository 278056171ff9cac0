module spt_core
  import spt_pkg::*;
#(
    parameter bit          Reduced     = 1'b0,
    parameter int unsigned EngineCount = NumEngines
) (
    input logic clk,
    input logic rst_n,

    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    output logic [          1:0] s_axil_bresp,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,

    input  logic [  AntDataW-1:0] s_axis_ant_tdata,
    input  logic [   InUserW-1:0] s_axis_ant_tuser,
    input  logic                  s_axis_ant_tlast,
    input  logic                  s_axis_ant_tvalid,
    output logic                  s_axis_ant_tready,
    output logic [NumTenants-1:0] ant_tenant_ready,
    input  logic [ ChanDataW-1:0] s_axis_chan_tdata,
    input  logic [   InUserW-1:0] s_axis_chan_tuser,
    input  logic                  s_axis_chan_tlast,
    input  logic                  s_axis_chan_tvalid,
    output logic                  s_axis_chan_tready,
    output logic [NumTenants-1:0] chan_tenant_ready,
    input  logic [   FeDataW-1:0] s_axis_fe_tdata,
    input  logic [   InUserW-1:0] s_axis_fe_tuser,
    input  logic                  s_axis_fe_tlast,
    input  logic                  s_axis_fe_tvalid,
    output logic                  s_axis_fe_tready,
    output logic [NumTenants-1:0] fe_tenant_ready,
    input  logic [ ApriDataW-1:0] s_axis_apri_tdata,
    input  logic [   InUserW-1:0] s_axis_apri_tuser,
    input  logic                  s_axis_apri_tlast,
    input  logic                  s_axis_apri_tvalid,
    output logic                  s_axis_apri_tready,
    output logic [NumTenants-1:0] apri_tenant_ready,

    output logic [  LlrDataW-1:0] m_axis_llr_tdata,
    output logic [  LlrKeepW-1:0] m_axis_llr_tkeep,
    output logic [   TenantW-1:0] m_axis_llr_tdest,
    output logic [  OutUserW-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,
    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    input  logic [NumTenants-1:0] llr_tenant_ready,

    output logic [NumTenants-1:0] irq
);

  logic                                             core_rst_n;
  logic                                             csr_rst_n;
  logic                                             desc_rst_n;
  logic                                             ingress_rst_n;
  logic                                             csr_awready;
  logic                                             csr_wready;
  logic                                             csr_arready;
  logic           [NumTenants-1:0]                  ing_ant_room;
  logic           [NumTenants-1:0]                  ing_chan_room;
  logic           [NumTenants-1:0]                  ing_fe_room;
  logic           [NumTenants-1:0]                  ing_apri_room;
  logic           [NumTenants-1:0]                  tenant_open;
  spt_cfg_t                                         cfg;
  logic           [NumTenants-1:0]                  csr_rot_flush;

  logic                                             csr_desc_submit_valid;
  spt_tenant_t                                      csr_desc_submit_tenant;
  spt_desc_t                                        csr_desc_submit_desc;
  logic                                             desc_csr_submit_done;
  logic                                             desc_csr_submit_ok;
  logic           [NumTenants-1:0][       TagW-1:0] desc_csr_next_tag;
  logic           [NumTenants-1:0][QueueCountW-1:0] desc_csr_queue_count;
  logic                                             desc_csr_done_valid;
  spt_tenant_t                                      desc_csr_done_tenant;
  spt_tag_t                                         desc_csr_done_tag;
  spt_fault_e                                       desc_csr_done_fault;
  logic                                             desc_csr_fault_valid;
  spt_tenant_t                                      desc_csr_fault_tenant;
  spt_tag_t                                         desc_csr_fault_tag;
  spt_fault_e                                       desc_csr_fault_code;

  logic           [NumTenants-1:0][       TagW-1:0] desc_ing_next_tag;
  logic           [NumTenants-1:0][ QueueDepth-1:0] desc_ing_malformed;
  logic           [NumTenants-1:0][ QueueDepth-1:0] desc_ing_apri;
  logic                                             ing_desc_rd_req;
  spt_tenant_t                                      ing_desc_rd_tenant;
  spt_tag_t                                         ing_desc_rd_tag;
  logic                                             desc_ing_rd_gnt;
  logic                                             desc_ing_rd_valid;
  spt_job_t                                         desc_ing_rd_job;
  logic                                             qrd_desc_rd_req;
  spt_tenant_t                                      qrd_desc_rd_tenant;
  spt_tag_t                                         qrd_desc_rd_tag;
  logic                                             desc_qrd_rd_gnt;
  logic                                             desc_qrd_rd_valid;
  spt_job_t                                         desc_qrd_rd_job;
  logic                                             ing_desc_close_valid;
  spt_close_t                                       ing_desc_close;

  spt_elems_t     [NumTenants-1:0]                  ing_csr_elem_in;
  logic           [NumTenants-1:0][            1:0] ing_csr_drop;
  logic           [NumTenants-1:0]                  ing_csr_apri_in;
  logic           [NumTenants-1:0]                  ing_csr_apri_drop;
  logic           [NumTenants-1:0][            4:0] sch_csr_nodes;
  logic           [NumTenants-1:0][  CtxQuotaW-1:0] sch_csr_ctx_held;
  logic           [NumTenants-1:0]                  egr_csr_elem_out;
  logic           [NumTenants-1:0]                  egr_csr_exhausted;
  logic                                             egr_desc_sent_valid;
  spt_tenant_t                                      egr_desc_sent_tenant;
  spt_tag_t                                         egr_desc_sent_tag;

  logic           [NumTenants-1:0]                  ing_qrd_matrix_valid;
  spt_matrix_id_t [NumTenants-1:0]                  ing_qrd_matrix_id;
  logic                                             qrd_ing_chan_rd_en;
  spt_tenant_t                                      qrd_ing_chan_rd_tenant;
  logic           [           5:0]                  qrd_ing_chan_rd_addr;
  logic           [ ChanDataW-1:0]                  ing_qrd_chan_rd_data;
  logic           [NumTenants-1:0]                  qrd_ing_matrix_pop;
  logic           [NumTenants-1:0]                  ing_rot_elem_valid;
  spt_ing_elem_t  [NumTenants-1:0]                  ing_rot_elem;
  logic                                             rot_ing_ant_rd_en;
  spt_tenant_t                                      rot_ing_ant_rd_tenant;
  logic           [           1:0]                  rot_ing_ant_rd_beat;
  logic           [  AntDataW-1:0]                  ing_rot_ant_rd_data;
  logic           [     ApriW-1:0]                  ing_rot_apri_rd_data;
  logic           [NumTenants-1:0]                  rot_ing_elem_pop;
  spt_tag_t       [NumTenants-1:0]                  ing_rot_done_tag;


  // front-end writes into the store, from the qr and rotation or from the ingress
  logic                                             ing_sto_slot_wr_en;
  spt_tenant_t                                      ing_sto_slot_wr_tenant;
  logic           [    RSlotW-1:0]                  ing_sto_slot_wr_slot;
  logic           [           3:0]                  ing_sto_slot_wr_beat;
  logic           [ SlotDataW-1:0]                  ing_sto_slot_wr_data;
  logic                                             ing_sto_slot_commit;
  spt_tenant_t                                      ing_sto_slot_commit_tenant;
  spt_slot_meta_t                                   ing_sto_slot_commit_meta;
  logic                                             ing_sto_vec_valid;
  spt_tenant_t                                      ing_sto_vec_tenant;
  spt_vec_entry_t                                   ing_sto_vec_entry;
  logic           [     ApriW-1:0]                  ing_sto_vec_apri;
  logic                                             fe_sto_slot_wr_en;
  spt_tenant_t                                      fe_sto_slot_wr_tenant;
  logic           [    RSlotW-1:0]                  fe_sto_slot_wr_slot;
  logic           [           3:0]                  fe_sto_slot_wr_beat;
  logic           [ SlotDataW-1:0]                  fe_sto_slot_wr_data;
  logic                                             fe_sto_slot_commit;
  spt_tenant_t                                      fe_sto_slot_commit_tenant;
  spt_slot_meta_t                                   fe_sto_slot_commit_meta;
  logic                                             fe_sto_vec_valid;
  spt_tenant_t                                      fe_sto_vec_tenant;
  spt_vec_entry_t                                   fe_sto_vec_entry;
  logic           [     ApriW-1:0]                  fe_sto_vec_apri;
  logic           [NumTenants-1:0]                  sto_slot_avail;
  logic           [NumTenants-1:0][     RSlotW-1:0] sto_slot_next;
  logic           [NumTenants-1:0]                  sto_vec_pop;

  logic           [NumTenants-1:0]                  desc_csr_flush_done;
  logic           [NumTenants-1:0]                  ing_csr_flush_done;
  logic           [NumTenants-1:0]                  qrd_csr_flush_done;
  logic           [NumTenants-1:0]                  rot_csr_flush_done;
  logic           [NumTenants-1:0]                  backend_csr_flush_done;
  logic           [NumTenants-1:0]                  flush_done;

  // reset release, then one copy for each unit
  spt_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(core_rst_n)
  );

  spt_rst_copy u_csr_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(core_rst_n),
      .rst_n_o     (csr_rst_n)
  );

  spt_rst_copy u_desc_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(core_rst_n),
      .rst_n_o     (desc_rst_n)
  );

  spt_rst_copy u_ingress_rst (
      .clk         (clk),
      .rst_n_i     (rst_n),
      .sync_rst_n_i(core_rst_n),
      .rst_n_o     (ingress_rst_n)
  );

  // control
  spt_csr u_csr (
      .clk                     (clk),
      .rst_n                   (csr_rst_n),
      .s_axil_awaddr_i         (s_axil_awaddr),
      .s_axil_awvalid_i        (s_axil_awvalid),
      .s_axil_awready_o        (csr_awready),
      .s_axil_wdata_i          (s_axil_wdata),
      .s_axil_wvalid_i         (s_axil_wvalid),
      .s_axil_wready_o         (csr_wready),
      .s_axil_bresp_o          (s_axil_bresp),
      .s_axil_bvalid_o         (s_axil_bvalid),
      .s_axil_bready_i         (s_axil_bready),
      .s_axil_araddr_i         (s_axil_araddr),
      .s_axil_arvalid_i        (s_axil_arvalid),
      .s_axil_arready_o        (csr_arready),
      .s_axil_rdata_o          (s_axil_rdata),
      .s_axil_rresp_o          (s_axil_rresp),
      .s_axil_rvalid_o         (s_axil_rvalid),
      .s_axil_rready_i         (s_axil_rready),
      .build_reduced_i         (Reduced),
      .csr_cfg_o               (cfg),
      .csr_rot_flush_o         (csr_rot_flush),
      .csr_desc_submit_valid_o (csr_desc_submit_valid),
      .csr_desc_submit_tenant_o(csr_desc_submit_tenant),
      .csr_desc_submit_desc_o  (csr_desc_submit_desc),
      .desc_csr_submit_done_i  (desc_csr_submit_done),
      .desc_csr_submit_ok_i    (desc_csr_submit_ok),
      .desc_csr_next_tag_i     (desc_csr_next_tag),
      .desc_csr_queue_count_i  (desc_csr_queue_count),
      .desc_csr_done_valid_i   (desc_csr_done_valid),
      .desc_csr_done_tenant_i  (desc_csr_done_tenant),
      .desc_csr_done_tag_i     (desc_csr_done_tag),
      .desc_csr_done_fault_i   (desc_csr_done_fault),
      .desc_csr_fault_valid_i  (desc_csr_fault_valid),
      .desc_csr_fault_tenant_i (desc_csr_fault_tenant),
      .desc_csr_fault_tag_i    (desc_csr_fault_tag),
      .desc_csr_fault_code_i   (desc_csr_fault_code),
      .ing_csr_elem_in_i       (ing_csr_elem_in),
      .ing_csr_drop_i          (ing_csr_drop),
      .ing_csr_apri_in_i       (ing_csr_apri_in),
      .ing_csr_apri_drop_i     (ing_csr_apri_drop),
      .sch_csr_nodes_i         (sch_csr_nodes),
      .sch_csr_ctx_held_i      (sch_csr_ctx_held),
      .egr_csr_elem_out_i      (egr_csr_elem_out),
      .egr_csr_exhausted_i     (egr_csr_exhausted),
      .flush_done_i            (flush_done),
      .irq_o                   (irq)
  );

  spt_desc u_desc (
      .clk                     (clk),
      .rst_n                   (desc_rst_n),
      .cfg_i                   (cfg),
      .csr_desc_submit_valid_i (csr_desc_submit_valid),
      .csr_desc_submit_tenant_i(csr_desc_submit_tenant),
      .csr_desc_submit_desc_i  (csr_desc_submit_desc),
      .desc_csr_submit_done_o  (desc_csr_submit_done),
      .desc_csr_submit_ok_o    (desc_csr_submit_ok),
      .desc_csr_next_tag_o     (desc_csr_next_tag),
      .desc_csr_queue_count_o  (desc_csr_queue_count),
      .desc_csr_done_valid_o   (desc_csr_done_valid),
      .desc_csr_done_tenant_o  (desc_csr_done_tenant),
      .desc_csr_done_tag_o     (desc_csr_done_tag),
      .desc_csr_done_fault_o   (desc_csr_done_fault),
      .desc_csr_fault_valid_o  (desc_csr_fault_valid),
      .desc_csr_fault_tenant_o (desc_csr_fault_tenant),
      .desc_csr_fault_tag_o    (desc_csr_fault_tag),
      .desc_csr_fault_code_o   (desc_csr_fault_code),
      .desc_csr_flush_done_o   (desc_csr_flush_done),
      .desc_ing_next_tag_o     (desc_ing_next_tag),
      .desc_ing_malformed_o    (desc_ing_malformed),
      .desc_ing_apri_o         (desc_ing_apri),
      .ing_desc_rd_req_i       (ing_desc_rd_req),
      .ing_desc_rd_tenant_i    (ing_desc_rd_tenant),
      .ing_desc_rd_tag_i       (ing_desc_rd_tag),
      .desc_ing_rd_gnt_o       (desc_ing_rd_gnt),
      .desc_ing_rd_valid_o     (desc_ing_rd_valid),
      .desc_ing_rd_job_o       (desc_ing_rd_job),
      .qrd_desc_rd_req_i       (qrd_desc_rd_req),
      .qrd_desc_rd_tenant_i    (qrd_desc_rd_tenant),
      .qrd_desc_rd_tag_i       (qrd_desc_rd_tag),
      .desc_qrd_rd_gnt_o       (desc_qrd_rd_gnt),
      .desc_qrd_rd_valid_o     (desc_qrd_rd_valid),
      .desc_qrd_rd_job_o       (desc_qrd_rd_job),
      .ing_desc_close_valid_i  (ing_desc_close_valid),
      .ing_desc_close_i        (ing_desc_close),
      .egr_desc_sent_valid_i   (egr_desc_sent_valid),
      .egr_desc_sent_tenant_i  (egr_desc_sent_tenant),
      .egr_desc_sent_tag_i     (egr_desc_sent_tag)
  );

  // input streams
  spt_ingress #(
      .Reduced(Reduced)
  ) u_ingress (
      .clk                         (clk),
      .rst_n                       (ingress_rst_n),
      .cfg_i                       (cfg),
      .s_axis_ant_tdata_i          (s_axis_ant_tdata),
      .s_axis_ant_tuser_i          (s_axis_ant_tuser),
      .s_axis_ant_tlast_i          (s_axis_ant_tlast),
      .s_axis_ant_tvalid_i         (s_axis_ant_tvalid),
      .ant_room_o                  (ing_ant_room),
      .s_axis_chan_tdata_i         (s_axis_chan_tdata),
      .s_axis_chan_tuser_i         (s_axis_chan_tuser),
      .s_axis_chan_tlast_i         (s_axis_chan_tlast),
      .s_axis_chan_tvalid_i        (s_axis_chan_tvalid),
      .chan_room_o                 (ing_chan_room),
      .s_axis_fe_tdata_i           (s_axis_fe_tdata),
      .s_axis_fe_tuser_i           (s_axis_fe_tuser),
      .s_axis_fe_tlast_i           (s_axis_fe_tlast),
      .s_axis_fe_tvalid_i          (s_axis_fe_tvalid),
      .fe_room_o                   (ing_fe_room),
      .s_axis_apri_tdata_i         (s_axis_apri_tdata),
      .s_axis_apri_tuser_i         (s_axis_apri_tuser),
      .s_axis_apri_tlast_i         (s_axis_apri_tlast),
      .s_axis_apri_tvalid_i        (s_axis_apri_tvalid),
      .apri_room_o                 (ing_apri_room),
      .ing_desc_rd_req_o           (ing_desc_rd_req),
      .ing_desc_rd_tenant_o        (ing_desc_rd_tenant),
      .ing_desc_rd_tag_o           (ing_desc_rd_tag),
      .desc_ing_rd_gnt_i           (desc_ing_rd_gnt),
      .desc_ing_rd_valid_i         (desc_ing_rd_valid),
      .desc_ing_rd_job_i           (desc_ing_rd_job),
      .desc_ing_next_tag_i         (desc_ing_next_tag),
      .desc_ing_malformed_i        (desc_ing_malformed),
      .desc_ing_apri_i             (desc_ing_apri),
      .ing_desc_close_valid_o      (ing_desc_close_valid),
      .ing_desc_close_o            (ing_desc_close),
      .ing_csr_elem_in_o           (ing_csr_elem_in),
      .ing_csr_drop_o              (ing_csr_drop),
      .ing_csr_apri_in_o           (ing_csr_apri_in),
      .ing_csr_apri_drop_o         (ing_csr_apri_drop),
      .ing_qrd_matrix_valid_o      (ing_qrd_matrix_valid),
      .ing_qrd_matrix_id_o         (ing_qrd_matrix_id),
      .qrd_ing_chan_rd_en_i        (qrd_ing_chan_rd_en),
      .qrd_ing_chan_rd_tenant_i    (qrd_ing_chan_rd_tenant),
      .qrd_ing_chan_rd_addr_i      (qrd_ing_chan_rd_addr),
      .ing_qrd_chan_rd_data_o      (ing_qrd_chan_rd_data),
      .qrd_ing_matrix_pop_i        (qrd_ing_matrix_pop),
      // verilator lint_off PINCONNECTEMPTY
      // room releases that no other port shows, left for the testbench
      .ing_ant_discard_o           (),
      // verilator lint_on PINCONNECTEMPTY
      .ing_rot_elem_valid_o        (ing_rot_elem_valid),
      .ing_rot_elem_o              (ing_rot_elem),
      .rot_ing_ant_rd_en_i         (rot_ing_ant_rd_en),
      .rot_ing_ant_rd_tenant_i     (rot_ing_ant_rd_tenant),
      .rot_ing_ant_rd_beat_i       (rot_ing_ant_rd_beat),
      .ing_rot_ant_rd_data_o       (ing_rot_ant_rd_data),
      .ing_rot_apri_rd_data_o      (ing_rot_apri_rd_data),
      .rot_ing_elem_pop_i          (rot_ing_elem_pop),
      .ing_rot_done_tag_o          (ing_rot_done_tag),
      .ing_sto_slot_wr_en_o        (ing_sto_slot_wr_en),
      .ing_sto_slot_wr_tenant_o    (ing_sto_slot_wr_tenant),
      .ing_sto_slot_wr_slot_o      (ing_sto_slot_wr_slot),
      .ing_sto_slot_wr_beat_o      (ing_sto_slot_wr_beat),
      .ing_sto_slot_wr_data_o      (ing_sto_slot_wr_data),
      .ing_sto_slot_commit_o       (ing_sto_slot_commit),
      .ing_sto_slot_commit_tenant_o(ing_sto_slot_commit_tenant),
      .ing_sto_slot_commit_meta_o  (ing_sto_slot_commit_meta),
      .sto_slot_avail_i            (sto_slot_avail),
      .sto_slot_next_i             (sto_slot_next),
      .ing_sto_vec_valid_o         (ing_sto_vec_valid),
      .ing_sto_vec_tenant_o        (ing_sto_vec_tenant),
      .ing_sto_vec_entry_o         (ing_sto_vec_entry),
      .ing_sto_vec_apri_o          (ing_sto_vec_apri),
      .sto_vec_pop_i               (sto_vec_pop),
      // verilator lint_off PINCONNECTEMPTY
      .ing_fe_record_done_o        (),
      .ing_apri_release_o          (),
      // verilator lint_on PINCONNECTEMPTY
      .ing_csr_flush_done_o        (ing_csr_flush_done)
  );

  // Every ready output is the reset copy of the unit behind it and flops, so it rises in the cycle
  // in which that unit leaves reset. ARREADY also falls with AWVALID or WVALID.
  assign s_axil_awready = csr_rst_n && csr_awready;
  assign s_axil_wready = csr_rst_n && csr_wready;
  assign s_axil_arready = csr_rst_n && csr_arready;

  assign tenant_open = cfg.tenant_en & ~cfg.tenant_flush;
  assign s_axis_ant_tready = !Reduced && ingress_rst_n;
  assign s_axis_chan_tready = !Reduced && ingress_rst_n;
  assign s_axis_fe_tready = Reduced && ingress_rst_n;
  assign s_axis_apri_tready = ingress_rst_n;
  assign ant_tenant_ready = ing_ant_room & tenant_open;
  assign chan_tenant_ready = ing_chan_room & tenant_open;
  assign fe_tenant_ready = ing_fe_room & tenant_open;
  assign apri_tenant_ready = ing_apri_room & tenant_open;

  // array front end
  if (!Reduced) begin : g_array
    logic                            qrd_rst_n;
    logic                            rot_rst_n;
    spt_cfg_t                        cfg_rot;
    logic                            qrd_rot_q_wr_en;
    spt_tenant_t                     qrd_rot_q_wr_tenant;
    logic           [     QBufW-1:0] qrd_rot_q_wr_buf;
    logic           [    LayerW-1:0] qrd_rot_q_wr_col;
    spt_cplx16_t    [  NumPorts-1:0] qrd_rot_q_wr_data;
    logic                            qrd_rot_q_commit;
    spt_tenant_t                     qrd_rot_q_commit_tenant;
    spt_qbuf_meta_t                  qrd_rot_q_commit_meta;
    logic           [NumTenants-1:0] rot_qrd_qbuf_free;
    logic                            qrd_sto_slot_wr_en;
    spt_tenant_t                     qrd_sto_slot_wr_tenant;
    logic           [    RSlotW-1:0] qrd_sto_slot_wr_slot;
    logic           [           3:0] qrd_sto_slot_wr_beat;
    logic           [ SlotDataW-1:0] qrd_sto_slot_wr_data;
    logic                            qrd_sto_slot_commit;
    spt_tenant_t                     qrd_sto_slot_commit_tenant;
    spt_slot_meta_t                  qrd_sto_slot_commit_meta;
    logic                            rot_sto_vec_valid;
    spt_tenant_t                     rot_sto_vec_tenant;
    spt_vec_entry_t                  rot_sto_vec_entry;
    logic           [     ApriW-1:0] rot_sto_vec_apri;

    always_comb begin
      cfg_rot              = cfg;
      cfg_rot.tenant_flush = csr_rot_flush;
    end

    spt_rst_copy u_qrd_rst (
        .clk         (clk),
        .rst_n_i     (rst_n),
        .sync_rst_n_i(core_rst_n),
        .rst_n_o     (qrd_rst_n)
    );

    spt_rst_copy u_rot_rst (
        .clk         (clk),
        .rst_n_i     (rst_n),
        .sync_rst_n_i(core_rst_n),
        .rst_n_o     (rot_rst_n)
    );

    spt_qrd u_qrd (
        .clk                         (clk),
        .rst_n                       (qrd_rst_n),
        .cfg_i                       (cfg),
        .ing_qrd_matrix_valid_i      (ing_qrd_matrix_valid),
        .ing_qrd_matrix_id_i         (ing_qrd_matrix_id),
        .qrd_ing_chan_rd_en_o        (qrd_ing_chan_rd_en),
        .qrd_ing_chan_rd_tenant_o    (qrd_ing_chan_rd_tenant),
        .qrd_ing_chan_rd_addr_o      (qrd_ing_chan_rd_addr),
        .ing_qrd_chan_rd_data_i      (ing_qrd_chan_rd_data),
        .qrd_ing_matrix_pop_o        (qrd_ing_matrix_pop),
        .qrd_desc_rd_req_o           (qrd_desc_rd_req),
        .qrd_desc_rd_tenant_o        (qrd_desc_rd_tenant),
        .qrd_desc_rd_tag_o           (qrd_desc_rd_tag),
        .desc_qrd_rd_gnt_i           (desc_qrd_rd_gnt),
        .desc_qrd_rd_valid_i         (desc_qrd_rd_valid),
        .desc_qrd_rd_job_i           (desc_qrd_rd_job),
        .qrd_rot_q_wr_en_o           (qrd_rot_q_wr_en),
        .qrd_rot_q_wr_tenant_o       (qrd_rot_q_wr_tenant),
        .qrd_rot_q_wr_buf_o          (qrd_rot_q_wr_buf),
        .qrd_rot_q_wr_col_o          (qrd_rot_q_wr_col),
        .qrd_rot_q_wr_data_o         (qrd_rot_q_wr_data),
        .qrd_rot_q_commit_o          (qrd_rot_q_commit),
        .qrd_rot_q_commit_tenant_o   (qrd_rot_q_commit_tenant),
        .qrd_rot_q_commit_meta_o     (qrd_rot_q_commit_meta),
        .rot_qrd_qbuf_free_i         (rot_qrd_qbuf_free),
        .qrd_sto_slot_wr_en_o        (qrd_sto_slot_wr_en),
        .qrd_sto_slot_wr_tenant_o    (qrd_sto_slot_wr_tenant),
        .qrd_sto_slot_wr_slot_o      (qrd_sto_slot_wr_slot),
        .qrd_sto_slot_wr_beat_o      (qrd_sto_slot_wr_beat),
        .qrd_sto_slot_wr_data_o      (qrd_sto_slot_wr_data),
        .qrd_sto_slot_commit_o       (qrd_sto_slot_commit),
        .qrd_sto_slot_commit_tenant_o(qrd_sto_slot_commit_tenant),
        .qrd_sto_slot_commit_meta_o  (qrd_sto_slot_commit_meta),
        .sto_slot_avail_i            (sto_slot_avail),
        .sto_slot_next_i             (sto_slot_next),
        .qrd_csr_flush_done_o        (qrd_csr_flush_done)
    );

    spt_rot u_rot (
        .clk                      (clk),
        .rst_n                    (rot_rst_n),
        .cfg_i                    (cfg_rot),
        .qrd_rot_q_wr_en_i        (qrd_rot_q_wr_en),
        .qrd_rot_q_wr_tenant_i    (qrd_rot_q_wr_tenant),
        .qrd_rot_q_wr_buf_i       (qrd_rot_q_wr_buf),
        .qrd_rot_q_wr_col_i       (qrd_rot_q_wr_col),
        .qrd_rot_q_wr_data_i      (qrd_rot_q_wr_data),
        .qrd_rot_q_commit_i       (qrd_rot_q_commit),
        .qrd_rot_q_commit_tenant_i(qrd_rot_q_commit_tenant),
        .qrd_rot_q_commit_meta_i  (qrd_rot_q_commit_meta),
        .rot_qrd_qbuf_free_o      (rot_qrd_qbuf_free),
        .ing_rot_elem_valid_i     (ing_rot_elem_valid),
        .ing_rot_elem_i           (ing_rot_elem),
        .rot_ing_ant_rd_en_o      (rot_ing_ant_rd_en),
        .rot_ing_ant_rd_tenant_o  (rot_ing_ant_rd_tenant),
        .rot_ing_ant_rd_beat_o    (rot_ing_ant_rd_beat),
        .ing_rot_ant_rd_data_i    (ing_rot_ant_rd_data),
        .ing_rot_apri_rd_data_i   (ing_rot_apri_rd_data),
        .rot_ing_elem_pop_o       (rot_ing_elem_pop),
        .ing_rot_done_tag_i       (ing_rot_done_tag),
        .rot_sto_vec_valid_o      (rot_sto_vec_valid),
        .rot_sto_vec_tenant_o     (rot_sto_vec_tenant),
        .rot_sto_vec_entry_o      (rot_sto_vec_entry),
        .rot_sto_vec_apri_o       (rot_sto_vec_apri),
        .sto_vec_pop_i            (sto_vec_pop),
        .rot_csr_flush_done_o     (rot_csr_flush_done)
    );

    assign fe_sto_slot_wr_en         = qrd_sto_slot_wr_en;
    assign fe_sto_slot_wr_tenant     = qrd_sto_slot_wr_tenant;
    assign fe_sto_slot_wr_slot       = qrd_sto_slot_wr_slot;
    assign fe_sto_slot_wr_beat       = qrd_sto_slot_wr_beat;
    assign fe_sto_slot_wr_data       = qrd_sto_slot_wr_data;
    assign fe_sto_slot_commit        = qrd_sto_slot_commit;
    assign fe_sto_slot_commit_tenant = qrd_sto_slot_commit_tenant;
    assign fe_sto_slot_commit_meta   = qrd_sto_slot_commit_meta;
    assign fe_sto_vec_valid          = rot_sto_vec_valid;
    assign fe_sto_vec_tenant         = rot_sto_vec_tenant;
    assign fe_sto_vec_entry          = rot_sto_vec_entry;
    assign fe_sto_vec_apri           = rot_sto_vec_apri;
  end else begin : g_reduced
    assign qrd_ing_chan_rd_en        = 1'b0;
    assign qrd_ing_chan_rd_tenant    = '0;
    assign qrd_ing_chan_rd_addr      = '0;
    assign qrd_ing_matrix_pop        = '0;
    assign qrd_desc_rd_req           = 1'b0;
    assign qrd_desc_rd_tenant        = '0;
    assign qrd_desc_rd_tag           = '0;
    assign rot_ing_ant_rd_en         = 1'b0;
    assign rot_ing_ant_rd_tenant     = '0;
    assign rot_ing_ant_rd_beat       = '0;
    assign rot_ing_elem_pop          = '0;
    assign qrd_csr_flush_done        = '1;
    assign rot_csr_flush_done        = '1;

    assign fe_sto_slot_wr_en         = ing_sto_slot_wr_en;
    assign fe_sto_slot_wr_tenant     = ing_sto_slot_wr_tenant;
    assign fe_sto_slot_wr_slot       = ing_sto_slot_wr_slot;
    assign fe_sto_slot_wr_beat       = ing_sto_slot_wr_beat;
    assign fe_sto_slot_wr_data       = ing_sto_slot_wr_data;
    assign fe_sto_slot_commit        = ing_sto_slot_commit;
    assign fe_sto_slot_commit_tenant = ing_sto_slot_commit_tenant;
    assign fe_sto_slot_commit_meta   = ing_sto_slot_commit_meta;
    assign fe_sto_vec_valid          = ing_sto_vec_valid;
    assign fe_sto_vec_tenant         = ing_sto_vec_tenant;
    assign fe_sto_vec_entry          = ing_sto_vec_entry;
    assign fe_sto_vec_apri           = ing_sto_vec_apri;
  end

  // store, scheduler, engines and egress
  spt_backend #(
      .EngineCount(EngineCount)
  ) u_backend (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .sync_rst_n                 (core_rst_n),
      .cfg_i                      (cfg),
      .fe_sto_slot_wr_en_i        (fe_sto_slot_wr_en),
      .fe_sto_slot_wr_tenant_i    (fe_sto_slot_wr_tenant),
      .fe_sto_slot_wr_slot_i      (fe_sto_slot_wr_slot),
      .fe_sto_slot_wr_beat_i      (fe_sto_slot_wr_beat),
      .fe_sto_slot_wr_data_i      (fe_sto_slot_wr_data),
      .fe_sto_slot_commit_i       (fe_sto_slot_commit),
      .fe_sto_slot_commit_tenant_i(fe_sto_slot_commit_tenant),
      .fe_sto_slot_commit_meta_i  (fe_sto_slot_commit_meta),
      .sto_slot_avail_o           (sto_slot_avail),
      .sto_slot_next_o            (sto_slot_next),
      .fe_sto_vec_valid_i         (fe_sto_vec_valid),
      .fe_sto_vec_tenant_i        (fe_sto_vec_tenant),
      .fe_sto_vec_entry_i         (fe_sto_vec_entry),
      .fe_sto_vec_apri_i          (fe_sto_vec_apri),
      .sto_vec_pop_o              (sto_vec_pop),
      .m_axis_llr_tdata_o         (m_axis_llr_tdata),
      .m_axis_llr_tkeep_o         (m_axis_llr_tkeep),
      .m_axis_llr_tdest_o         (m_axis_llr_tdest),
      .m_axis_llr_tuser_o         (m_axis_llr_tuser),
      .m_axis_llr_tlast_o         (m_axis_llr_tlast),
      .m_axis_llr_tvalid_o        (m_axis_llr_tvalid),
      .m_axis_llr_tready_i        (m_axis_llr_tready),
      .llr_tenant_ready_i         (llr_tenant_ready),
      .egr_desc_sent_valid_o      (egr_desc_sent_valid),
      .egr_desc_sent_tenant_o     (egr_desc_sent_tenant),
      .egr_desc_sent_tag_o        (egr_desc_sent_tag),
      .sch_csr_nodes_o            (sch_csr_nodes),
      .sch_csr_ctx_held_o         (sch_csr_ctx_held),
      .egr_csr_elem_out_o         (egr_csr_elem_out),
      .egr_csr_exhausted_o        (egr_csr_exhausted),
      .backend_csr_flush_done_o   (backend_csr_flush_done)
  );

  assign flush_done = desc_csr_flush_done & ing_csr_flush_done & qrd_csr_flush_done &
                      rot_csr_flush_done & backend_csr_flush_done;

endmodule

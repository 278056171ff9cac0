module spt_egress
  import spt_pkg::*;
  import spt_egress_pkg::*;
#(
    parameter int unsigned EngineInputs = NumEngines,
    parameter int unsigned RobEntries   = RobDepth
) (
    input logic     clk,
    input logic     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the egress reads only the flush bits
    input spt_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic             [EngineInputs-1:0] eng_egr_res_valid_i,
    input  spt_result_beat_t [EngineInputs-1:0] eng_egr_res_i,
    output logic             [EngineInputs-1:0] egr_eng_res_ready_o,

    output logic [  LlrDataW-1:0] m_axis_llr_tdata_o,
    output logic [  LlrKeepW-1:0] m_axis_llr_tkeep_o,
    output logic [   TenantW-1:0] m_axis_llr_tdest_o,
    output logic [  OutUserW-1:0] m_axis_llr_tuser_o,
    output logic                  m_axis_llr_tlast_o,
    output logic                  m_axis_llr_tvalid_o,
    input  logic                  m_axis_llr_tready_i,
    input  logic [NumTenants-1:0] llr_tenant_ready_i,

    output logic [NumTenants-1:0] egr_sch_rob_free_o,

    output logic        egr_desc_sent_valid_o,
    output spt_tenant_t egr_desc_sent_tenant_o,
    output spt_tag_t    egr_desc_sent_tag_o,

    output logic [NumTenants-1:0] egr_csr_elem_out_o,
    output logic [NumTenants-1:0] egr_csr_exhausted_o,
    output logic [NumTenants-1:0] egr_csr_flush_done_o
);

  localparam int unsigned IndexW = $clog2(RobEntries);
  localparam int unsigned ElemAddrW = TenantW + IndexW;
  localparam int unsigned BeatAddrW = ElemAddrW + BeatW;
  localparam int unsigned GroupAddrW = IndexW + BeatW;

  logic                                              grant_valid;
  spt_tenant_t                                       grant_tenant;
  logic                                              wr_valid;
  spt_result_beat_t                                  wr_beat;
  logic                                              wr_live;
  logic             [    IndexW-1:0]                 wr_index;
  egr_meta_t                                         wr_meta;

  logic             [NumTenants-1:0][    IndexW-1:0] head;
  logic             [NumTenants-1:0]                 head_done;
  logic                                              retire;
  spt_tenant_t                                       retire_tenant;

  logic                                              data_rd_en;
  logic             [ BeatAddrW-1:0]                 data_rd_addr;
  spt_tenant_t                                       data_rd_group;
  logic             [  LlrDataW-1:0]                 data_rd_data;
  logic                                              meta_rd_en;
  logic             [ ElemAddrW-1:0]                 meta_rd_addr;
  egr_meta_t                                         meta_rd_data;

  // registered read requests
  logic             [NumTenants-1:0]                 data_ren_b;
  logic             [NumTenants-1:0][GroupAddrW-1:0] data_raddr_b;
  logic             [NumTenants-1:0]                 data_wen;
  logic             [NumTenants-1:0][  LlrDataW-1:0] data_group_rdata;
  spt_tenant_t                                       data_rd_group_b;
  spt_tenant_t                                       data_rd_group_c;
  logic                                              meta_ren_b;
  logic             [ ElemAddrW-1:0]                 meta_raddr_b;

  logic                                              sent_valid;
  spt_tenant_t                                       sent_tenant;
  spt_tag_t                                          sent_tag;
  logic                                              sent_exhausted;
  logic             [NumTenants-1:0]                 out_busy;
  logic             [NumTenants-1:0]                 flush_done_q;

  // result arbiter
  spt_egress_arb #(
      .EngineInputs(EngineInputs)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .res_valid_i   (eng_egr_res_valid_i),
      .res_i         (eng_egr_res_i),
      .res_ready_o   (egr_eng_res_ready_o),
      .grant_valid_o (grant_valid),
      .grant_tenant_o(grant_tenant),
      .beat_valid_o  (wr_valid),
      .beat_o        (wr_beat)
  );

  // reorder buffer writes, none for a tenant in reset
  assign wr_live  = wr_valid && !cfg_i.tenant_flush[wr_beat.tenant];
  assign wr_index = wr_beat.rob[IndexW-1:0];

  always_comb begin
    wr_meta.last_beat   = wr_beat.beat;
    wr_meta.bytes       = wr_beat.bytes;
    wr_meta.tag         = wr_beat.tag;
    wr_meta.last_of_job = wr_beat.last_of_job;
    wr_meta.exhausted   = wr_beat.exhausted;
  end

  // The read request is registered once per tenant group of 16 data macros and once for the meta
  // macros, so that the egress read selection ends at flops. The group copies carry keep so that
  // synthesis does not merge them. Read data returns two cycles after the request.
  for (genvar group = 0; group < NumTenants; group++) begin : gen_data_group
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_ren_b[group]   <= 1'b0;
        data_raddr_b[group] <= '0;
      end else begin
        data_ren_b[group] <= data_rd_en && data_rd_group == spt_tenant_t'(group);
        if (data_rd_en && data_rd_group == spt_tenant_t'(group)) begin
          data_raddr_b[group] <= data_rd_addr[GroupAddrW-1:0];
        end
      end
    end

    assign data_wen[group] = wr_live && wr_beat.tenant == spt_tenant_t'(group);

    spt_ram_1r1w #(
        .Depth(RobEntries * RobBeats),
        .Width(LlrDataW)
    ) u_data_ram (
        .clk    (clk),
        .wen_i  (data_wen[group]),
        .waddr_i({wr_index, wr_beat.beat}),
        .wdata_i(wr_beat.data),
        .ren_i  (data_ren_b[group]),
        .raddr_i(data_raddr_b[group]),
        .rdata_o(data_group_rdata[group])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_rd_group_b <= '0;
      data_rd_group_c <= '0;
      meta_ren_b      <= 1'b0;
      meta_raddr_b    <= '0;
    end else begin
      if (data_rd_en) begin
        data_rd_group_b <= data_rd_group;
      end
      if (|data_ren_b) begin
        data_rd_group_c <= data_rd_group_b;
      end
      meta_ren_b <= meta_rd_en;
      if (meta_rd_en) begin
        meta_raddr_b <= meta_rd_addr;
      end
    end
  end

  assign data_rd_group = data_rd_addr[BeatAddrW-1-:TenantW];
  assign data_rd_data  = data_group_rdata[data_rd_group_c];

  spt_ram_1r1w #(
      .Depth(NumTenants * RobEntries),
      .Width($bits(egr_meta_t))
  ) u_meta_ram (
      .clk    (clk),
      .wen_i  (wr_live && wr_beat.last),
      .waddr_i({wr_beat.tenant, wr_index}),
      .wdata_i(wr_meta),
      .ren_i  (meta_ren_b),
      .raddr_i(meta_raddr_b),
      .rdata_o(meta_rd_data)
  );

  // completion flags and heads
  spt_egress_rob #(
      .Entries(RobEntries),
      .IndexW (IndexW)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush_i        (cfg_i.tenant_flush),
      .set_i          (wr_live && wr_beat.last),
      .set_tenant_i   (wr_beat.tenant),
      .set_index_i    (wr_index),
      .retire_i       (retire),
      .retire_tenant_i(retire_tenant),
      .head_o         (head),
      .head_done_o    (head_done)
  );

  // output stream
  spt_egress_out #(
      .IndexW(IndexW)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush_i            (cfg_i.tenant_flush),
      .head_i             (head),
      .head_done_i        (head_done),
      .retire_o           (retire),
      .retire_tenant_o    (retire_tenant),
      .data_rd_en_o       (data_rd_en),
      .data_rd_addr_o     (data_rd_addr),
      .data_rd_data_i     (data_rd_data),
      .meta_rd_en_o       (meta_rd_en),
      .meta_rd_addr_o     (meta_rd_addr),
      .meta_rd_data_i     (meta_rd_data),
      .m_axis_llr_tdata_o (m_axis_llr_tdata_o),
      .m_axis_llr_tkeep_o (m_axis_llr_tkeep_o),
      .m_axis_llr_tdest_o (m_axis_llr_tdest_o),
      .m_axis_llr_tuser_o (m_axis_llr_tuser_o),
      .m_axis_llr_tlast_o (m_axis_llr_tlast_o),
      .m_axis_llr_tvalid_o(m_axis_llr_tvalid_o),
      .m_axis_llr_tready_i(m_axis_llr_tready_i),
      .llr_tenant_ready_i (llr_tenant_ready_i),
      .sent_valid_o       (sent_valid),
      .sent_tenant_o      (sent_tenant),
      .sent_tag_o         (sent_tag),
      .sent_exhausted_o   (sent_exhausted),
      .busy_o             (out_busy)
  );

  // element events
  always_comb begin
    egr_sch_rob_free_o = '0;
    egr_csr_elem_out_o = '0;
    egr_csr_exhausted_o = '0;
    egr_sch_rob_free_o[sent_tenant] = sent_valid;
    egr_csr_elem_out_o[sent_tenant] = sent_valid;
    egr_csr_exhausted_o[sent_tenant] = sent_valid && sent_exhausted;
  end

  assign egr_desc_sent_valid_o  = sent_valid;
  assign egr_desc_sent_tenant_o = sent_tenant;
  assign egr_desc_sent_tag_o    = sent_tag;

  // flush completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        flush_done_q[t] <= cfg_i.tenant_flush[t] && !out_busy[t] &&
            !(wr_valid && wr_beat.tenant == spt_tenant_t'(t)) &&
            !(grant_valid && grant_tenant == spt_tenant_t'(t));
      end
    end
  end

  assign egr_csr_flush_done_o = flush_done_q;

endmodule

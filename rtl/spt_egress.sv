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
  localparam int unsigned GroupAddrW = IndexW + BeatW;

  logic                                              grant_valid;
  spt_tenant_t                                       grant_tenant;
  logic                                              wr_valid;
  spt_result_beat_t                                  wr_beat;
  logic                                              wr_live_q;
  logic             [NumTenants-1:0]                 flush_q;
  logic             [    IndexW-1:0]                 wr_index;
  egr_meta_t                                         wr_meta;

  logic             [NumTenants-1:0][    IndexW-1:0] head;
  logic             [NumTenants-1:0]                 head_done;
  logic                                              retire;
  spt_tenant_t                                       retire_tenant;

  logic             [NumTenants-1:0]                 data_rd_en;
  logic             [NumTenants-1:0][GroupAddrW-1:0] data_rd_addr;
  logic             [NumTenants-1:0][  LlrDataW-1:0] data_rd_data;
  logic             [NumTenants-1:0]                 meta_rd_en;
  logic             [NumTenants-1:0][    IndexW-1:0] meta_rd_addr;
  egr_meta_t        [NumTenants-1:0]                 meta_rd_data;

  // registered read requests
  logic             [NumTenants-1:0]                 data_ren_b;
  logic             [NumTenants-1:0][GroupAddrW-1:0] data_raddr_b;
  logic             [NumTenants-1:0]                 meta_ren_b;
  logic             [NumTenants-1:0][    IndexW-1:0] meta_raddr_b;
  logic             [NumTenants-1:0]                 data_wen;
  logic             [NumTenants-1:0]                 meta_wen;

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

  // Beats are dropped for a tenant in reset when they are granted, and the flush that clears the
  // done flags is registered. The write decodes of the reorder RAMs and of the done flags then start
  // at flops and not at the ports.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_live_q <= 1'b0;
      flush_q   <= '0;
    end else begin
      wr_live_q <= grant_valid && !cfg_i.tenant_flush[grant_tenant];
      flush_q   <= cfg_i.tenant_flush;
    end
  end

  assign wr_index = wr_beat.rob[IndexW-1:0];

  always_comb begin
    wr_meta.last_beat   = wr_beat.beat;
    wr_meta.bytes       = wr_beat.bytes;
    wr_meta.tag         = wr_beat.tag;
    wr_meta.last_of_job = wr_beat.last_of_job;
    wr_meta.exhausted   = wr_beat.exhausted;
  end

  // Every tenant has its own data and meta RAMs, each with its own registered read request, so that
  // the read selection ends at flops and the read-ahead of one tenant never waits for another. The
  // group copies carry keep so that synthesis does not merge them. Read data returns two cycles
  // after the request.
  for (genvar group = 0; group < NumTenants; group++) begin : gen_data_group
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_ren_b[group]   <= 1'b0;
        data_raddr_b[group] <= '0;
        meta_ren_b[group]   <= 1'b0;
        meta_raddr_b[group] <= '0;
      end else begin
        data_ren_b[group] <= data_rd_en[group];
        meta_ren_b[group] <= meta_rd_en[group];
        if (data_rd_en[group]) begin
          data_raddr_b[group] <= data_rd_addr[group];
        end
        if (meta_rd_en[group]) begin
          meta_raddr_b[group] <= meta_rd_addr[group];
        end
      end
    end

    assign data_wen[group] = wr_valid && wr_live_q && wr_beat.tenant == spt_tenant_t'(group);
    assign meta_wen[group] = data_wen[group] && wr_beat.last;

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
        .rdata_o(data_rd_data[group])
    );

    spt_ram_1r1w #(
        .Depth(RobEntries),
        .Width($bits(egr_meta_t))
    ) u_meta_ram (
        .clk    (clk),
        .wen_i  (meta_wen[group]),
        .waddr_i(wr_index),
        .wdata_i(wr_meta),
        .ren_i  (meta_ren_b[group]),
        .raddr_i(meta_raddr_b[group]),
        .rdata_o(meta_rd_data[group])
    );
  end

  // completion flags and heads
  spt_egress_rob #(
      .Entries(RobEntries),
      .IndexW (IndexW)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush_i        (flush_q),
      .set_i          (wr_valid && wr_live_q && wr_beat.last),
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

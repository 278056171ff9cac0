module spt_egress_fv
  import spt_pkg::*;
(
    input logic                       clk,
    input logic [           1:0]      start_request,
    input logic [           1:0]      start_tenant,
    input logic [           1:0][1:0] start_beats,
    input logic [           1:0]      offer,
    input logic [NumTenants-1:0]      llr_tenant_ready,
    input logic                       tready
);

  localparam int unsigned Engines = 2;
  localparam int unsigned Entries = 2;
  localparam int unsigned IndexW = 1;
  localparam int unsigned ProgressBound = 24;

  logic                                                init_q = 1'b1;
  logic                                                rst_n;
  spt_cfg_t                                            cfg;

  // engine models
  logic             [   Engines-1:0]                   busy_q;
  logic             [   Engines-1:0]                   shown_q;
  spt_tenant_t      [   Engines-1:0]                   tenant_q;
  spt_tag_t         [   Engines-1:0]                   seq_q;
  logic             [   Engines-1:0][        1:0]      last_beat_q;
  logic             [   Engines-1:0][        1:0]      beat_q;
  logic             [   Engines-1:0]                   res_valid;
  spt_result_beat_t [   Engines-1:0]                   res;
  logic             [   Engines-1:0]                   res_ready;
  logic             [   Engines-1:0]                   start;

  // allocation shadow of the scheduler
  spt_tag_t         [           1:0]                   alloc_q;
  logic             [           1:0][        2:0]      used_q;
  logic             [           1:0][Entries-1:0][1:0] beats_of_q;
  logic             [           1:0][Entries-1:0]      delivered_q;

  // output monitor
  spt_tag_t         [           1:0]                   expect_q;
  logic                                                inside_q;
  logic             [           1:0]                   out_beat_q;
  logic             [           7:0]                   wait_q        [2];

  logic             [  LlrDataW-1:0]                   tdata;
  logic             [  LlrKeepW-1:0]                   tkeep;
  logic             [   TenantW-1:0]                   tdest;
  logic             [  OutUserW-1:0]                   tuser;
  logic                                                tlast;
  logic                                                tvalid;
  logic             [NumTenants-1:0]                   rob_free;
  logic                                                sent_valid;
  spt_tenant_t                                         sent_tenant;
  spt_tag_t                                            sent_tag;
  logic             [NumTenants-1:0]                   elem_out;
  logic             [NumTenants-1:0]                   exhausted;
  logic             [NumTenants-1:0]                   flush_done;

  // element identity in the low bits of every beat; the rest of the word is not checked, which
  // keeps most of the reorder RAM out of the proof
  localparam int unsigned CheckW = 5;

  function automatic logic [LlrDataW-1:0] encode(spt_tenant_t t, spt_tag_t seq, logic [1:0] beat);
    return LlrDataW'({~seq, t, seq[1:0], t[0], beat});
  endfunction

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end
  assign rst_n = !init_q;

  always_comb begin
    cfg = '0;
    cfg.tenant_en = 4'b0011;
  end

  // an engine takes an element of tenant 0 or 1 while the tenant has a free reorder entry
  always_comb begin
    logic [1:0][2:0] used;
    used = used_q;
    for (int unsigned e = 0; e < Engines; e++) begin
      start[e] = !busy_q[e] && start_request[e] && used[start_tenant[e]] < 3'(Entries) && rst_n;
      if (start[e]) begin
        used[start_tenant[e]] = used[start_tenant[e]] + 1'b1;
      end
    end
    for (int unsigned e = 0; e < Engines; e++) begin
      res_valid[e] = busy_q[e] && (shown_q[e] || offer[e]);
      res[e] = '0;
      res[e].tenant = tenant_q[e];
      res[e].rob = RobW'(seq_q[e][IndexW-1:0]);
      res[e].beat = beat_q[e];
      res[e].last = beat_q[e] == last_beat_q[e];
      res[e].bytes = beat_q[e] == last_beat_q[e] ? 5'd9 : 5'd16;
      res[e].tag = seq_q[e];
      res[e].last_of_job = seq_q[e][0];
      res[e].exhausted = seq_q[e][1];
      res[e].data = encode(tenant_q[e], seq_q[e], beat_q[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= '0;
      shown_q     <= '0;
      alloc_q     <= '0;
      used_q      <= '0;
      delivered_q <= '0;
    end else begin
      logic [1:0][2:0] used;
      spt_tag_t [1:0] alloc;
      used  = used_q;
      alloc = alloc_q;
      for (int unsigned e = 0; e < Engines; e++) begin
        shown_q[e] <= res_valid[e] && !res_ready[e];
        if (start[e]) begin
          busy_q[e] <= 1'b1;
          tenant_q[e] <= {1'b0, start_tenant[e]};
          seq_q[e] <= alloc[start_tenant[e]];
          last_beat_q[e] <= start_beats[e];
          beat_q[e] <= '0;
          beats_of_q[start_tenant[e]][alloc[start_tenant[e]][IndexW-1:0]] <= start_beats[e];
          alloc[start_tenant[e]] = alloc[start_tenant[e]] + 1'b1;
          used[start_tenant[e]]  = used[start_tenant[e]] + 1'b1;
        end else if (res_valid[e] && res_ready[e]) begin
          beat_q[e] <= beat_q[e] + 1'b1;
          if (res[e].last) begin
            busy_q[e] <= 1'b0;
            delivered_q[tenant_q[e][0]][seq_q[e][IndexW-1:0]] <= 1'b1;
          end
        end
      end
      for (int unsigned t = 0; t < 2; t++) begin
        if (rob_free[t]) begin
          used[t] = used[t] - 1'b1;
        end
      end
      if (tvalid && tready && !inside_q) begin
        delivered_q[tdest[0]][expect_q[tdest[0]][IndexW-1:0]] <= 1'b0;
      end
      alloc_q <= alloc;
      used_q  <= used;
    end
  end

  spt_egress #(
      .EngineInputs(Engines),
      .RobEntries  (Entries)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_i                 (cfg),
      .eng_egr_res_valid_i   (res_valid),
      .eng_egr_res_i         (res),
      .egr_eng_res_ready_o   (res_ready),
      .m_axis_llr_tdata_o    (tdata),
      .m_axis_llr_tkeep_o    (tkeep),
      .m_axis_llr_tdest_o    (tdest),
      .m_axis_llr_tuser_o    (tuser),
      .m_axis_llr_tlast_o    (tlast),
      .m_axis_llr_tvalid_o   (tvalid),
      .m_axis_llr_tready_i   (tready),
      .llr_tenant_ready_i    (llr_tenant_ready),
      .egr_sch_rob_free_o    (rob_free),
      .egr_desc_sent_valid_o (sent_valid),
      .egr_desc_sent_tenant_o(sent_tenant),
      .egr_desc_sent_tag_o   (sent_tag),
      .egr_csr_elem_out_o    (elem_out),
      .egr_csr_exhausted_o   (exhausted),
      .egr_csr_flush_done_o  (flush_done)
  );

  // output monitor: the next element of each tenant in allocation order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_q   <= '0;
      inside_q   <= 1'b0;
      out_beat_q <= '0;
    end else if (tvalid && tready) begin
      inside_q   <= !tlast;
      out_beat_q <= tlast ? 2'd0 : out_beat_q + 1'b1;
      if (tlast) begin
        expect_q[tdest[0]] <= expect_q[tdest[0]] + 1'b1;
      end
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_progress
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_q[t] <= '0;
      end else if (!delivered_q[t][expect_q[t][IndexW-1:0]] || (tvalid && tdest == 2'(t))) begin
        wait_q[t] <= '0;
      end else if (llr_tenant_ready[t] && tready) begin
        wait_q[t] <= wait_q[t] + 1'b1;
      end
    end
  end

  // Pick rule of the output stream. Ages count up to the delays of the rule and then hold.
  localparam int unsigned DoneDelay = 6;
  localparam int unsigned PickDelay = 5;
  localparam int unsigned PickDelayLong = 6;

  logic [1:0][Entries-1:0]      rule_done_q;
  logic [1:0][Entries-1:0][2:0] rule_done_age_q;
  logic [1:0][Entries-1:0]      rule_long_q;
  logic [1:0][ IndexW-1:0]      rule_head_q;
  logic [1:0][        2:0]      rule_pick_age_q;
  logic [1:0]                   rule_pick_long_q;
  logic                         rule_last_q;
  logic [1:0]                   rule_candidate;
  logic                         rule_pick;
  logic                         rule_sel;
  logic                         rule_pick_q;
  logic                         rule_sel_q;
  logic                         out_shown_q;
  logic                         out_start;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      rule_candidate[t] = llr_tenant_ready[t] && rule_done_q[t][rule_head_q[t]] &&
          32'(rule_done_age_q[t][rule_head_q[t]]) >= DoneDelay &&
          32'(rule_pick_age_q[t]) >= (rule_pick_long_q[t] ? PickDelayLong : PickDelay);
    end
    rule_pick = (!tvalid || (tlast && tready)) && |rule_candidate;
    rule_sel  = rule_candidate[!rule_last_q] ? !rule_last_q : rule_last_q;
    out_start = tvalid && !inside_q && !out_shown_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_done_q      <= '0;
      rule_head_q      <= '0;
      rule_pick_age_q  <= 3'(PickDelayLong);
      rule_pick_long_q <= '0;
      rule_last_q      <= 1'b0;
      rule_pick_q      <= 1'b0;
      rule_sel_q       <= 1'b0;
      out_shown_q      <= 1'b0;
    end else begin
      rule_pick_q <= rule_pick;
      rule_sel_q  <= rule_sel;
      out_shown_q <= tvalid && !tready;
      for (int unsigned t = 0; t < 2; t++) begin
        if (32'(rule_pick_age_q[t]) < PickDelayLong) begin
          rule_pick_age_q[t] <= rule_pick_age_q[t] + 1'b1;
        end
        for (int unsigned i = 0; i < Entries; i++) begin
          if (32'(rule_done_age_q[t][i]) < DoneDelay) begin
            rule_done_age_q[t][i] <= rule_done_age_q[t][i] + 1'b1;
          end
        end
      end
      for (int unsigned e = 0; e < Engines; e++) begin
        if (res_valid[e] && res_ready[e] && res[e].last) begin
          rule_done_q[res[e].tenant[0]][res[e].rob[IndexW-1:0]] <= 1'b1;
          rule_done_age_q[res[e].tenant[0]][res[e].rob[IndexW-1:0]] <= 3'd1;
          rule_long_q[res[e].tenant[0]][res[e].rob[IndexW-1:0]] <= res[e].beat == 2'd3;
        end
      end
      if (rule_pick) begin
        rule_done_q[rule_sel][rule_head_q[rule_sel]] <= 1'b0;
        rule_head_q[rule_sel] <= rule_head_q[rule_sel] + 1'b1;
        rule_pick_age_q[rule_sel] <= 3'd1;
        rule_pick_long_q[rule_sel] <= rule_long_q[rule_sel][rule_head_q[rule_sel]];
        rule_last_q <= rule_sel;
      end
    end
  end

  logic     [1:0] expect_beats;
  spt_tag_t       expect_seq;
  assign expect_seq   = expect_q[tdest[0]];
  assign expect_beats = beats_of_q[tdest[0]][expect_seq[IndexW-1:0]];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // in order, once each, uncorrupted
      assert (!tvalid || tdest[1] == 1'b0);
      assert (!tvalid || tdata[CheckW-1:0] == encode(tdest, expect_seq, out_beat_q) [CheckW-1:0]);
      assert (!tvalid || tuser == {expect_seq[1], expect_seq[0], expect_seq});
      assert (!tvalid || tlast == (out_beat_q == expect_beats));
      assert (!tvalid || tkeep == (tlast ? 16'h01ff : 16'hffff));
      // nothing leaves before it was issued and completed
      assert (!tvalid || inside_q || delivered_q[tdest[0]][expect_seq[IndexW-1:0]]);
      assert (used_q[0] <= 3'(Entries) && used_q[1] <= 3'(Entries));
      assert (3'(alloc_q[0] - expect_q[0]) <= 3'(Entries) && 3'(alloc_q[1] - expect_q[1]) <= 3'(Entries));
      // pick rule: the first candidate after the tenant picked last starts, and nothing else
      assert (out_start == rule_pick_q && (!out_start || tdest[0] == rule_sel_q));
      // nothing lost: a completed oldest element leaves within a bounded number of ready cycles
      assert (wait_q[0] < 8'(ProgressBound) && wait_q[1] < 8'(ProgressBound));
      // reachability: a reordered pair leaves in order, and both tenants send
      cover (tvalid && tready && tlast && tdest == 2'd0 && expect_q[0] == 8'd0 && delivered_q[0][1]);
      cover (tvalid && tready && tlast && tdest == 2'd1 && expect_q[0] == 8'd1);
      cover (rule_pick && rule_candidate == 2'b11);
    end
  end

endmodule

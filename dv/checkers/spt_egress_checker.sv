module spt_egress_checker
  import spt_pkg::*;
#(
    parameter int unsigned EngineInputs = NumEngines,
    parameter int unsigned RobEntries   = RobDepth
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic             [  NumTenants-1:0] flush,
    input logic             [EngineInputs-1:0] res_valid,
    input spt_result_beat_t [EngineInputs-1:0] res,
    input logic             [EngineInputs-1:0] res_ready,
    input logic             [    LlrDataW-1:0] tdata,
    input logic             [    LlrKeepW-1:0] tkeep,
    input logic             [     TenantW-1:0] tdest,
    input logic             [    OutUserW-1:0] tuser,
    input logic                                tlast,
    input logic                                tvalid,
    input logic                                tready,
    input logic             [  NumTenants-1:0] llr_tenant_ready,
    input logic             [  NumTenants-1:0] rob_free,
    input logic                                sent_valid,
    input spt_tenant_t                         sent_tenant,
    input logic             [  NumTenants-1:0] elem_out,
    input logic             [  NumTenants-1:0] exhausted,
    input logic             [  NumTenants-1:0] flush_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // engine result handshake
  for (genvar e = 0; e < EngineInputs; e++) begin : g_engine
    a_res_hold :
    assert property (res_valid[e] && !res_ready[e] && !flush[res[e].tenant] |=>
                     res_valid[e] && $stable(
        res[e]
    ));
    a_res_beat :
    assert property (res_valid[e] |-> res[e].bytes <= 5'd16 && res[e].bytes != '0);
  end

  // output stream
  logic                  inside_q;
  logic                  shown_q;
  logic [           2:0] beats_q;
  logic                  start;
  logic [NumTenants-1:0] ready_q;

  assign start = tvalid && !inside_q && !shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= 1'b0;
      shown_q  <= 1'b0;
      ready_q  <= '0;
      beats_q  <= '0;
    end else begin
      shown_q <= tvalid && !tready;
      ready_q <= llr_tenant_ready;
      if (tvalid && tready) begin
        inside_q <= !tlast;
        beats_q  <= tlast ? '0 : beats_q + 1'b1;
      end
    end
  end

  a_axis_hold :
  assert property (tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tdest
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));
  a_start_ready :
  assert property (start |-> ready_q[tdest]);
  a_element_length :
  assert property (tvalid |-> beats_q < 3'(RobBeats));
  a_element_dest :
  assert property (tvalid && inside_q |-> $stable(tdest) && $stable(tuser));
  a_keep_full :
  assert property (tvalid && !tlast |-> tkeep == '1);
  a_keep_packed :
  assert property (tvalid && tlast |-> tkeep != '0 && ((tkeep + 1'b1) & tkeep) == '0);

  // element events
  a_sent_after_last :
  assert property (sent_valid |-> $past(tvalid && tready && tlast));
  a_free_onehot :
  assert property ($onehot0(rob_free));
  a_free_sent :
  assert property (rob_free == (sent_valid ? NumTenants'(1) << sent_tenant : '0));
  a_out_event :
  assert property (elem_out == rob_free);
  a_exhausted_event :
  assert property ((exhausted & ~elem_out) == '0);

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    a_flush_done :
    assert property (flush_done[t] |-> $past(flush[t]));
    a_flush_quiet :
    assert property (flush_done[t] |-> !(tvalid && tdest == spt_tenant_t'(t)));
  end

  // Pick rule of the output stream, from the ports alone. A tenant is a candidate once its next
  // element's last result beat was taken 6 cycles ago and its previous element was picked 5 cycles
  // ago (6 after four beats). In a cycle in which the output is free, the first candidate after
  // the tenant picked last must start in the next cycle, and no element may start otherwise.
  localparam int unsigned IndexW = $clog2(RobEntries);
  localparam int unsigned DoneDelay = 6;
  localparam int unsigned PickDelay = 5;
  localparam int unsigned PickDelayLong = 6;

  logic        [          31:0]                                rule_cycle_q;
  logic        [NumTenants-1:0][RobEntries-1:0]                rule_done_q;
  logic        [NumTenants-1:0][RobEntries-1:0][         31:0] rule_done_at_q;
  logic        [NumTenants-1:0][RobEntries-1:0]                rule_long_q;
  logic        [NumTenants-1:0][    IndexW-1:0]                rule_head_q;
  logic        [NumTenants-1:0]                                rule_picked_q;
  logic        [NumTenants-1:0][          31:0]                rule_pick_at_q;
  logic        [NumTenants-1:0]                                rule_pick_long_q;
  spt_tenant_t                                                 rule_last_q;
  logic        [NumTenants-1:0]                                rule_candidate;
  logic                                                        rule_free;
  logic                                                        rule_pick;
  spt_tenant_t                                                 rule_sel;
  logic                                                        rule_pick_q;
  spt_tenant_t                                                 rule_sel_q;

  function automatic spt_tenant_t rule_next(logic [NumTenants-1:0] request, spt_tenant_t last);
    rule_next = last;
    for (int unsigned offset = NumTenants; offset >= 1; offset--) begin
      if (request[last+spt_tenant_t'(offset)]) begin
        rule_next = last + spt_tenant_t'(offset);
      end
    end
  endfunction

  always_comb begin
    rule_free = !tvalid || (tlast && tready);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      rule_candidate[t] = llr_tenant_ready[t] && !flush[t] && rule_done_q[t][rule_head_q[t]] &&
          rule_cycle_q - rule_done_at_q[t][rule_head_q[t]] >= DoneDelay &&
          (!rule_picked_q[t] || rule_cycle_q - rule_pick_at_q[t] >=
           (rule_pick_long_q[t] ? PickDelayLong : PickDelay));
    end
    rule_pick = rule_free && |rule_candidate;
    rule_sel  = rule_next(rule_candidate, rule_last_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_cycle_q     <= '0;
      rule_done_q      <= '0;
      rule_head_q      <= '0;
      rule_picked_q    <= '0;
      rule_pick_long_q <= '0;
      rule_last_q      <= '0;
      rule_pick_q      <= 1'b0;
      rule_sel_q       <= '0;
    end else begin
      rule_cycle_q <= rule_cycle_q + 1'b1;
      rule_pick_q  <= rule_pick;
      rule_sel_q   <= rule_sel;
      for (int unsigned e = 0; e < EngineInputs; e++) begin
        if (res_valid[e] && res_ready[e] && res[e].last && !flush[res[e].tenant]) begin
          rule_done_q[res[e].tenant][res[e].rob[IndexW-1:0]] <= 1'b1;
          rule_done_at_q[res[e].tenant][res[e].rob[IndexW-1:0]] <= rule_cycle_q;
          rule_long_q[res[e].tenant][res[e].rob[IndexW-1:0]] <= res[e].beat == 2'd3;
        end
      end
      if (rule_pick) begin
        rule_done_q[rule_sel][rule_head_q[rule_sel]] <= 1'b0;
        rule_head_q[rule_sel] <= rule_head_q[rule_sel] + 1'b1;
        rule_picked_q[rule_sel] <= 1'b1;
        rule_pick_at_q[rule_sel] <= rule_cycle_q;
        rule_pick_long_q[rule_sel] <= rule_long_q[rule_sel][rule_head_q[rule_sel]];
        rule_last_q <= rule_sel;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush[t]) begin
          rule_done_q[t] <= '0;
          rule_head_q[t] <= '0;
        end
      end
    end
  end

  a_pick_rule :
  assert property (rule_pick_q |-> start && tdest == rule_sel_q);
  a_pick_none :
  assert property (!rule_pick_q |-> !start);

  c_pick_contested :
  cover property (rule_pick && !$onehot(rule_candidate));

  c_stall :
  cover property (tvalid && !tready);
  c_long :
  cover property (tvalid && tlast && beats_q == 3'd3);

endmodule

bind spt_egress spt_egress_checker #(
    .EngineInputs(EngineInputs),
    .RobEntries  (RobEntries)
) u_spt_egress_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (cfg_i.tenant_flush),
    .res_valid       (eng_egr_res_valid_i),
    .res             (eng_egr_res_i),
    .res_ready       (egr_eng_res_ready_o),
    .tdata           (m_axis_llr_tdata_o),
    .tkeep           (m_axis_llr_tkeep_o),
    .tdest           (m_axis_llr_tdest_o),
    .tuser           (m_axis_llr_tuser_o),
    .tlast           (m_axis_llr_tlast_o),
    .tvalid          (m_axis_llr_tvalid_o),
    .tready          (m_axis_llr_tready_i),
    .llr_tenant_ready(llr_tenant_ready_i),
    .rob_free        (egr_sch_rob_free_o),
    .sent_valid      (egr_desc_sent_valid_o),
    .sent_tenant     (egr_desc_sent_tenant_o),
    .elem_out        (egr_csr_elem_out_o),
    .exhausted       (egr_csr_exhausted_o),
    .flush_done      (egr_csr_flush_done_o)
);

module spt_sched_checker
  import spt_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic                                           clk,
    input logic                                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the rules read only the enables, flushes, quotas and lending limit
    input spt_cfg_t                                       cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [NumTenants-1:0]                head_valid,
    input spt_slot_meta_t [NumTenants-1:0]                head_meta,
    input logic                                           issue_valid,
    input spt_tenant_t                                    issue_tenant,
    input logic           [   EngineW-1:0]                issue_engine,
    input logic           [      RobW-1:0]                issue_rob,
    input logic                                           issue_ready,
    input logic           [NumEngines-1:0]                node_valid,
    input logic           [NumTenants-1:0]                rob_free,
    input logic           [NumTenants-1:0][       RobW:0] rob_used,
    input logic           [NumTenants-1:0][     RobW-1:0] rob_alloc,
    input logic           [NumTenants-1:0][CtxQuotaW-1:0] held,
    input logic           [NumTenants-1:0][          4:0] nodes,
    input logic           [NumTenants-1:0][ DeficitW-1:0] node_credit,
    input logic           [NumTenants-1:0]                credit,
    input logic           [NumTenants-1:0]                flush_done,
    input logic           [NumTenants-1:0]                contending,
    input logic           [NumTenants-1:0][          7:0] charge,
    input logic                                           refill
);

  localparam int unsigned QuotaSumW = CtxQuotaW + TenantW + 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // independent context rule, from the state one cycle before the issue
  logic [NumTenants-1:0] context_rule;
  logic [NumTenants-1:0] context_rule_q;

  always_ff @(posedge clk) begin
    context_rule_q <= context_rule;
  end

  always_comb begin
    logic [QuotaSumW-1:0] quota_sum;
    logic [QuotaSumW-1:0] pool_used;
    logic [QuotaSumW-1:0] pool_size;
    quota_sum = '0;
    pool_used = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (cfg.tenant_en[t]) begin
        quota_sum += QuotaSumW'(cfg.ctx_quota[t]);
      end
      if (held[t] > cfg.ctx_quota[t]) begin
        pool_used += QuotaSumW'(held[t] - cfg.ctx_quota[t]);
      end
    end
    pool_size = quota_sum < QuotaSumW'(TotalContexts) ? QuotaSumW'(TotalContexts) - quota_sum : '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      context_rule[t] = held[t] < cfg.ctx_quota[t] ||
          (head_meta[t].budget <= cfg.lend_limit && pool_used < pool_size);
    end
  end

  // node credit: every expansion is paid for, and a round ends once no tenant holding a context
  // has credit left
  localparam longint NodeCreditLow = -(64'sd1 <<< (DeficitW - 1));

  logic   [NumTenants-1:0] node_holding;
  logic                    node_round;
  longint                  node_next    [NumTenants];
  longint                  node_next_q  [NumTenants];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NumTenants; t++) node_next_q[t] <= 0;
    end else begin
      node_next_q <= node_next;
    end
  end

  always_comb begin
    node_round = 1'b0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      node_holding[t] = held[t] != '0;
      if (node_holding[t]) node_round = 1'b1;
    end
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (node_holding[t] && $signed(node_credit[t]) > 0) node_round = 1'b0;
    end
    for (int unsigned t = 0; t < NumTenants; t++) begin
      longint left;
      longint quantum;
      left = longint'($signed(node_credit[t])) - longint'(nodes[t]);
      quantum = longint'(cfg.weight[t]) * longint'(cfg.quantum);
      if (cfg.tenant_flush[t]) begin
        node_next[t] = 0;
      end else if (node_round && cfg.tenant_en[t]) begin
        node_next[t] = left >= 0 ? quantum : left + quantum;
      end else begin
        node_next[t] = left;
      end
      if (node_next[t] < NodeCreditLow) node_next[t] = NodeCreditLow;
    end
  end

  // element overhead from the load format: the header, ceil(n/2) constant words, ceil(n(n-1)/10)
  // Rs words, ceil(n/5) vector words and the a-priori words, two words a beat, and the coded bits
  function automatic int unsigned overhead(spt_slot_meta_t meta);
    int unsigned n;
    int unsigned words;
    n = int'(meta.layers);
    words = 1 + (n + 1) / 2 + (n * (n - 1) + 9) / 10 + (n + 4) / 5;
    if (meta.apri) words += n > 4 ? 2 : 1;
    return (words + 1) / 2 + int'(meta.bits);
  endfunction

  // issue handshake with the store
  a_issue_ready :
  assert property (issue_valid |-> issue_ready);
  a_issue_head :
  assert property (issue_valid |-> head_valid[issue_tenant] && cfg.tenant_en[issue_tenant] &&
                   !cfg.tenant_flush[issue_tenant]);
  a_issue_engine :
  assert property (issue_valid |-> 32'(issue_engine) < EngineCount);
  a_issue_spacing :
  assert property (issue_valid |=> !issue_valid);
  a_issue_rob :
  assert property (issue_valid |-> issue_rob == rob_alloc[issue_tenant]);
  a_issue_context_rule :
  assert property (issue_valid && $stable(
      cfg.ctx_quota
  ) && $stable(
      cfg.tenant_en
  ) && $stable(
      cfg.lend_limit
  ) |-> context_rule_q[issue_tenant]);

  // node counts
  logic [7:0] node_total;
  always_comb begin
    node_total = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      node_total += 8'(nodes[t]);
    end
  end

  a_nodes_total :
  assert property (node_total <= 8'($past($countones(node_valid))));

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    a_rob_range :
    assert property (rob_used[t] <= (RobW + 1)'(RobDepth));
    a_rob_room :
    assert property (issue_valid && issue_tenant == spt_tenant_t'(t) |->
                     rob_used[t] < (RobW + 1)'(RobDepth));
    a_rob_free_held :
    assert property (rob_free[t] && !cfg.tenant_flush[t] |-> rob_used[t] != '0);
    a_held_range :
    assert property (held[t] <= CtxQuotaW'(TotalContexts));
    a_held_rise :
    assert property (held[t] > $past(
        held[t]
    ) |-> held[t] == $past(
        held[t]
    ) + 1'b1 && $past(
        issue_valid && issue_tenant == spt_tenant_t'(t)
    ));
    a_charge :
    assert property ($past(head_valid[t]) |-> 32'(charge[t]) == $past(overhead(head_meta[t])));
    // charge_q has no reset and is loaded every cycle, also from the metadata of an empty store
    // head, which comes from an unwritten or freed slot. The deficit takes it only on an issue, so
    // an issue must follow a valid head and charge the overhead of the element it issues.
    a_charge_valid :
    assert property (issue_valid && issue_tenant == spt_tenant_t'(t) |-> $past(head_valid[t]));
    a_charge_issued :
    assert property (issue_valid && issue_tenant == spt_tenant_t'(t) |->
                     32'(charge[t]) == overhead(head_meta[t]));
    c_charge_flagged :
    cover property ($past(head_valid[t] && head_meta[t].apri) && 32'(charge[t]) == $past(
        overhead(head_meta[t])
    ));
    a_nodes_range :
    assert property (nodes[t] <= 5'(EngineCount));
    a_nodes_flush :
    assert property (cfg.tenant_flush[t] |=> nodes[t] == '0);
    a_flush_done :
    assert property (flush_done[t] |-> $past(cfg.tenant_flush[t]) && held[t] == '0);
    a_flush_reset :
    assert property (cfg.tenant_flush[t] |=> rob_used[t] == '0 && rob_alloc[t] == '0);
    a_credit :
    assert property (credit[t] == $past($signed(node_credit[t]) > 0 && !cfg.tenant_flush[t]));
    a_credit_flush :
    assert property (cfg.tenant_flush[t] |=> !credit[t]);
    a_node_credit_step :
    assert property (longint'($signed(node_credit[t])) == node_next_q[t]);
  end

  // share bound between every pair of tenants backlogged together
  localparam int unsigned Overhead = int'(elem_load_beats(LayerCountW'(MaxLayers), 1'b1)) + MaxBits;
  localparam longint SaturationEdge = 64'sd1 <<< (DeficitW - 1);

  logic   [NumTenants-1:0] config_changed;
  logic   [NumTenants-1:0] config_fresh_q;
  longint                  served         [NumTenants];
  longint                  overdraft      [NumTenants];
  logic   [ CtxQuotaW-1:0] held_max_q     [NumTenants];
  logic   [   BudgetW-1:0] budget_max_q   [NumTenants];
  logic   [   WeightW-1:0] weight_q       [NumTenants];
  logic   [  QuantumW-1:0] quantum_q;

  always_ff @(posedge clk) begin
    quantum_q <= cfg.quantum;
    for (int unsigned t = 0; t < NumTenants; t++) weight_q[t] <= cfg.weight[t];
  end

  // the deficit is at most w * QUANTUM once a refill or a reset follows the last change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_fresh_q <= '1;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_max_q[t]   <= '0;
        budget_max_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (config_changed[t]) begin
          config_fresh_q[t] <= 1'b0;
        end else if (cfg.tenant_flush[t] || (refill && cfg.tenant_en[t])) begin
          config_fresh_q[t] <= 1'b1;
        end
        if (held[t] > held_max_q[t]) held_max_q[t] <= held[t];
        if (head_valid[t] && head_meta[t].budget > budget_max_q[t]) begin
          budget_max_q[t] <= head_meta[t].budget;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic [CtxQuotaW-1:0] held_most;
      held_most = held[t] > held_max_q[t] ? held[t] : held_max_q[t];
      config_changed[t] = cfg.weight[t] != weight_q[t] || cfg.quantum != quantum_q;
      served[t] = longint'(nodes[t]) +
          (issue_valid && issue_tenant == spt_tenant_t'(t) ? longint'(charge[t]) : 0);
      overdraft[t] = longint'(Overhead) + longint'(held_most) * longint'(budget_max_q[t]) - 1;
    end
  end

  for (genvar a = 0; a < NumTenants; a++) begin : g_first
    for (genvar b = a + 1; b < NumTenants; b++) begin : g_second
      logic   together;
      logic   window_q;
      longint balance_q;
      longint bound;

      assign together = cfg.tenant_en[a] && cfg.tenant_en[b] && !cfg.tenant_flush[a] &&
          !cfg.tenant_flush[b] && config_fresh_q[a] && config_fresh_q[b] && !config_changed[a] &&
          !config_changed[b] && !(refill && !(contending[a] && contending[b]));
      assign bound = longint'(cfg.weight[b]) *
          (longint'(cfg.weight[a]) * longint'(cfg.quantum) + overdraft[a]) +
          longint'(cfg.weight[a]) *
          (longint'(cfg.weight[b]) * longint'(cfg.quantum) + overdraft[b]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q  <= 1'b0;
          balance_q <= 0;
        end else begin
          window_q <= together;
          balance_q <= (window_q ? balance_q : 0) +
              longint'(cfg.weight[b]) * served[a] - longint'(cfg.weight[a]) * served[b];
        end
      end

      a_share_bound :
      assert property (window_q && overdraft[a] < SaturationEdge && overdraft[b] < SaturationEdge
                       |-> balance_q <= bound && -balance_q <= bound);
    end
  end

  // Contention from the specification's own terms, reported at every refill that finds an enabled
  // tenant not contending, so that share measurements can leave out the windows it spoils. The
  // report gives four bits a tenant: no head element, no free reorder entry, no context available
  // and no free context in any engine.
  import "DPI-C" function void spt_sched_refill_idle(input int reasons);

  localparam int unsigned HeldSumW = CtxQuotaW + TenantW;

  logic [HeldSumW-1:0] held_sum;
  logic                engine_free_q;

  always_comb begin
    held_sum = '0;
    for (int unsigned t = 0; t < NumTenants; t++) held_sum += HeldSumW'(held[t]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_free_q <= 1'b0;
    end else begin
      engine_free_q <= held_sum < HeldSumW'(EngineCount * NumContexts);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && refill) begin
      int reasons;
      reasons = 0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (cfg.tenant_en[t] && !cfg.tenant_flush[t]) begin
          if (!head_valid[t]) reasons |= 1 << (4 * t);
          if (rob_used[t] >= (RobW + 1)'(RobDepth)) reasons |= 2 << (4 * t);
          if (!context_rule[t]) reasons |= 4 << (4 * t);
          if (!engine_free_q) reasons |= 8 << (4 * t);
        end
      end
      if (reasons != 0) spt_sched_refill_idle(reasons);
    end
  end

  c_issue :
  cover property (issue_valid);
  c_rob_full :
  cover property (rob_used[0] == (RobW + 1)'(RobDepth));
  c_credit_split :
  cover property (credit != '0 && credit != '1);
  c_lent :
  cover property (issue_valid && held[issue_tenant] >= cfg.ctx_quota[issue_tenant]);

endmodule

bind spt_sched spt_sched_checker #(
    .EngineCount(EngineCount)
) u_spt_sched_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg_i),
    .head_valid  (sto_sch_head_valid_i),
    .head_meta   (sto_sch_head_meta_i),
    .issue_valid (sch_sto_issue_valid_o),
    .issue_tenant(sch_sto_issue_tenant_o),
    .issue_engine(sch_sto_issue_engine_o),
    .issue_rob   (sch_sto_issue_rob_o),
    .issue_ready (sto_sch_issue_ready_i),
    .node_valid  (eng_sch_node_valid_i),
    .rob_free    (egr_sch_rob_free_i),
    .rob_used    (rob_used_q),
    .rob_alloc   (rob_alloc_q),
    .held        (held),
    .nodes       (sch_csr_nodes_o),
    .flush_done  (sch_csr_flush_done_o),
    .node_credit (node_credit_q),
    .credit      (sch_eng_credit_o),
    .contending  (contending),
    .charge      (charge_q),
    .refill      (u_drr.replenish)
);

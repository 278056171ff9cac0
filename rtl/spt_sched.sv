module spt_sched
  import spt_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic     clk,
    input logic     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // budget caps, clip levels and thresholds belong to other units
    input spt_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic           [NumTenants-1:0] sto_sch_head_valid_i,
    input  spt_slot_meta_t [NumTenants-1:0] sto_sch_head_meta_i,
    output logic                            sch_sto_issue_valid_o,
    output spt_tenant_t                     sch_sto_issue_tenant_o,
    output logic           [   EngineW-1:0] sch_sto_issue_engine_o,
    output logic           [  ContextW-1:0] sch_sto_issue_ctx_o,
    output logic           [      RobW-1:0] sch_sto_issue_rob_o,
    input  logic                            sto_sch_issue_ready_i,

    input logic        [NumEngines-1:0]               eng_sch_node_valid_i,
    input spt_tenant_t [NumEngines-1:0]               eng_sch_node_tenant_i,
    input logic        [NumEngines-1:0]               eng_sch_ctx_free_valid_i,
    input logic        [NumEngines-1:0][ContextW-1:0] eng_sch_ctx_free_ctx_i,

    input logic [NumTenants-1:0] egr_sch_rob_free_i,

    input logic                sto_sch_load_start_valid_i,
    input logic [ EngineW-1:0] sto_sch_load_start_engine_i,
    input logic [ContextW-1:0] sto_sch_load_start_ctx_i,

    output logic [NumTenants-1:0]                sch_eng_credit_o,
    output logic [NumTenants-1:0][          4:0] sch_csr_nodes_o,
    output logic [NumTenants-1:0][CtxQuotaW-1:0] sch_csr_ctx_held_o,
    output logic [NumTenants-1:0]                sch_csr_flush_done_o
);

  localparam int unsigned ChargeW = 8;
  localparam int unsigned NodeW = 5;
  localparam int unsigned RobCountW = RobW + 1;
  localparam logic signed [DeficitW:0] NodeCreditMin = -((DeficitW + 1)'(1) <<< (DeficitW - 1));

  typedef logic signed [DeficitW-1:0] credit_t;

  // registered store heads
  logic        [NumTenants-1:0]                head_valid_q;
  logic        [NumTenants-1:0][  ChargeW-1:0] charge_q;
  logic        [NumTenants-1:0]                lend_ok_q;

  // reorder entries
  logic        [NumTenants-1:0][     RobW-1:0] rob_alloc_q;
  logic        [NumTenants-1:0][RobCountW-1:0] rob_used_q;
  logic        [NumTenants-1:0]                rob_ok;

  // contexts
  logic        [   EngineW-1:0]                best_engine;
  logic        [  ContextW-1:0]                best_ctx;
  logic                                        any_free;
  logic        [NumTenants-1:0]                quota_ok;
  logic                                        pool_ok;
  logic        [NumTenants-1:0][CtxQuotaW-1:0] held;

  // decision
  logic        [NumTenants-1:0]                contending;
  logic        [NumTenants-1:0][    NodeW-1:0] nodes_q;
  logic                                        issue;
  spt_tenant_t                                 issue_tenant;
  logic                                        issue_q;
  logic        [NumTenants-1:0]                flush_done_q;
  // node credit
  credit_t     [NumTenants-1:0]                node_credit_q;
  logic        [NumTenants-1:0]                node_active;
  logic        [NumTenants-1:0]                node_positive;
  logic                                        node_round_end;
  logic        [NumTenants-1:0]                credit_q;

  // store heads
  // The lending bit is cleared while the store head is empty, because the budget of an empty head
  // comes from a slot entry that may never have been written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= '0;
      lend_ok_q    <= '0;
    end else begin
      head_valid_q <= sto_sch_head_valid_i & ~cfg_i.tenant_flush;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        lend_ok_q[t] <= sto_sch_head_valid_i[t] &&
            sto_sch_head_meta_i[t].budget <= cfg_i.lend_limit;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      charge_q[t] <=
          ChargeW'(elem_load_beats(sto_sch_head_meta_i[t].layers, sto_sch_head_meta_i[t].apri)) +
          ChargeW'(sto_sch_head_meta_i[t].bits);
    end
  end

  // node expansions per tenant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodes_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic [NodeW-1:0] count;
        count = '0;
        for (int unsigned e = 0; e < EngineCount; e++) begin
          if (eng_sch_node_valid_i[e] && eng_sch_node_tenant_i[e] == spt_tenant_t'(t)) begin
            count = count + 1'b1;
          end
        end
        nodes_q[t] <= cfg_i.tenant_flush[t] ? '0 : count;
      end
    end
  end

  // contexts and engine choice
  spt_sched_ctx #(
      .EngineCount(EngineCount)
  ) u_ctx (
      .clk           (clk),
      .rst_n         (rst_n),
      .tenant_en_i   (cfg_i.tenant_en),
      .ctx_quota_i   (cfg_i.ctx_quota),
      .tenant_flush_i(cfg_i.tenant_flush),
      .free_valid_i  (eng_sch_ctx_free_valid_i),
      .free_ctx_i    (eng_sch_ctx_free_ctx_i),
      .alloc_i       (issue),
      .alloc_tenant_i(issue_tenant),
      .start_valid_i (sto_sch_load_start_valid_i),
      .start_engine_i(sto_sch_load_start_engine_i),
      .start_ctx_i   (sto_sch_load_start_ctx_i),
      .best_engine_o (best_engine),
      .best_ctx_o    (best_ctx),
      .any_free_o    (any_free),
      .quota_ok_o    (quota_ok),
      .pool_ok_o     (pool_ok),
      .held_o        (held)
  );

  // contending tenants
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      rob_ok[t] = !rob_used_q[t][RobW];
      contending[t] = head_valid_q[t] && cfg_i.tenant_en[t] && !cfg_i.tenant_flush[t] &&
          rob_ok[t] && any_free && (quota_ok[t] || (lend_ok_q[t] && pool_ok));
    end
  end

  // weighted deficit round robin
  spt_sched_drr #(
      .ChargeW(ChargeW),
      .NodeW  (NodeW)
  ) u_drr (
      .clk           (clk),
      .rst_n         (rst_n),
      .tenant_en_i   (cfg_i.tenant_en),
      .tenant_flush_i(cfg_i.tenant_flush),
      .weight_i      (cfg_i.weight),
      .quantum_i     (cfg_i.quantum),
      .contending_i  (contending),
      .charge_i      (charge_q),
      .nodes_i       (nodes_q),
      .slot_i        (!issue_q),
      .ready_i       (sto_sch_issue_ready_i),
      .issue_o       (issue),
      .issue_tenant_o(issue_tenant)
  );

  // node credit for the engines' expansion order
  // It is charged node expansions only, because the issue deficit also pays for load beats and
  // llr cycles, which would let a tenant with few long elements take more than its share of nodes.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      node_active[t]   = held[t] != '0;
      node_positive[t] = node_credit_q[t] > 0;
    end
    node_round_end = node_active != '0 && (node_active & node_positive) == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_credit_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic signed [DeficitW:0] spent;
        logic signed [DeficitW:0] topped;
        logic signed [DeficitW:0] quantum;
        quantum = (DeficitW + 1)'(cfg_i.weight[t]) * (DeficitW + 1)'(cfg_i.quantum);
        spent   = (DeficitW + 1)'(node_credit_q[t]) - (DeficitW + 1)'($signed({1'b0, nodes_q[t]}));
        topped  = spent + quantum;
        if (cfg_i.tenant_flush[t]) begin
          node_credit_q[t] <= '0;
        end else if (node_round_end && cfg_i.tenant_en[t]) begin
          node_credit_q[t] <= spent >= 0 ? DeficitW'(quantum) :
              (topped < NodeCreditMin ? DeficitW'(NodeCreditMin) : DeficitW'(topped));
        end else begin
          node_credit_q[t] <= spent < NodeCreditMin ? DeficitW'(NodeCreditMin) : DeficitW'(spent);
        end
      end
    end
  end

  // credit flags to the engines, registered because they fan out to all of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= node_positive & ~cfg_i.tenant_flush;
    end
  end

  // the registered engine choice and context flags trail an issue by one cycle, so the cycle
  // after an issue makes no decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue;
    end
  end

  // reorder allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_alloc_q <= '0;
      rob_used_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic take;
        take = issue && issue_tenant == spt_tenant_t'(t);
        if (cfg_i.tenant_flush[t]) begin
          rob_alloc_q[t] <= '0;
          rob_used_q[t]  <= '0;
        end else begin
          if (take) begin
            rob_alloc_q[t] <= rob_alloc_q[t] + 1'b1;
          end
          rob_used_q[t] <= rob_used_q[t] + RobCountW'(take) - RobCountW'(egr_sch_rob_free_i[t]);
        end
      end
    end
  end

  // flush completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        flush_done_q[t] <= cfg_i.tenant_flush[t] && held[t] == '0;
      end
    end
  end

  assign sch_sto_issue_valid_o  = issue;
  assign sch_sto_issue_tenant_o = issue_tenant;
  assign sch_sto_issue_engine_o = best_engine;
  assign sch_sto_issue_ctx_o    = best_ctx;
  assign sch_sto_issue_rob_o    = rob_alloc_q[issue_tenant];
  assign sch_eng_credit_o       = credit_q;
  assign sch_csr_nodes_o        = nodes_q;
  assign sch_csr_ctx_held_o     = held;
  assign sch_csr_flush_done_o   = flush_done_q;

endmodule

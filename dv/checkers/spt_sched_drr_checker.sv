module spt_sched_drr_checker
  import spt_pkg::*;
#(
    parameter int unsigned ChargeW = 8,
    parameter int unsigned NodeW   = 5,
    parameter int unsigned CreditW = WeightW + QuantumW
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [NumTenants-1:0]               tenant_en,
    input logic        [NumTenants-1:0]               tenant_flush,
    input logic        [NumTenants-1:0][ WeightW-1:0] weight,
    input logic        [  QuantumW-1:0]               quantum,
    input logic        [NumTenants-1:0]               contending,
    input logic        [NumTenants-1:0][ ChargeW-1:0] charge,
    input logic        [NumTenants-1:0][   NodeW-1:0] nodes,
    input logic                                       issue,
    input spt_tenant_t                                issue_tenant,
    input logic                                       replenish,
    input logic        [NumTenants-1:0]               eligible,
    input logic        [NumTenants-1:0][DeficitW-1:0] deficit,
    input logic        [NumTenants-1:0][ CreditW-1:0] credit
);

  localparam int unsigned WideW = 64;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef logic signed [WideW-1:0] wide_t;

  function automatic wide_t deficit_of(int unsigned t);
    return wide_t'($signed(deficit[t]));
  endfunction

  logic settled_q;

  // configuration unchanged for two cycles, so the registered credit matches it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= $stable(weight) && $stable(quantum);
    end
  end

  // issue and replenish rules
  a_issue_eligible :
  assert property (issue |-> eligible[issue_tenant]);
  a_eligible_deficit :
  assert property (issue |-> deficit_of(32'(issue_tenant)) > 0 && contending[issue_tenant]);
  a_replenish_idle :
  assert property (replenish |-> eligible == '0 && contending != '0);
  a_not_both :
  assert property (!(issue && replenish));

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    a_credit :
    assert property (settled_q && $stable(
        weight
    ) && $stable(
        quantum
    ) |-> credit[t] == CreditW'(weight[t]) * CreditW'(quantum));
    a_one_quantum :
    assert property (replenish && tenant_en[t] && !tenant_flush[t] |=> deficit_of(
        t
    ) <= wide_t'(credit[t]));
    a_flush_zero :
    assert property (tenant_flush[t] |=> deficit[t] == '0);

    // a contending tenant pays every unit of service from its deficit and gets every full credit
    wide_t spent;
    wide_t level;
    wide_t expected;
    wide_t level_q;
    wide_t spent_q;
    wide_t credit_q;
    logic  replenish_q;

    assign level = deficit_of(t);
    assign spent = wide_t'(nodes[t]) +
        (issue && issue_tenant == spt_tenant_t'(t) ? wide_t'(charge[t]) : 0);
    assign expected = level_q - spent_q + (replenish_q ? credit_q : 0);

    always_ff @(posedge clk) begin
      level_q     <= level;
      spent_q     <= spent;
      credit_q    <= wide_t'(credit[t]);
      replenish_q <= replenish;
    end

    a_cap :
    assert property (settled_q && $stable(weight) && $stable(quantum) |-> level <= credit_q);
    a_step_accounting :
    assert property (contending[t] && tenant_en[t] && !tenant_flush[t] |=> level == expected);
  end

  // share accounting over a window in which tenants a and b both contend: the service of each
  // is its starting deficit minus its deficit now plus the credit of every round, so
  // S_a w_b - S_b w_a = w_b (D_a(start) - D_a) - w_a (D_b(start) - D_b), and with
  // D <= w Q and D >= the lowest deficit seen, |S_a w_b - S_b w_a| <= 2 Q w_a w_b - low (w_a + w_b)
  for (genvar a = 0; a < NumTenants; a++) begin : g_first
    for (genvar b = a + 1; b < NumTenants; b++) begin : g_second
      logic  both;
      logic  window_q;
      wide_t start_a_q;
      wide_t start_b_q;
      wide_t service_a_q;
      wide_t service_b_q;
      wide_t low_q;
      wide_t balance;
      wide_t bound;
      wide_t accounted;
      wide_t low_now;

      assign both = contending[a] && contending[b] && tenant_en[a] && tenant_en[b] &&
          !tenant_flush[a] && !tenant_flush[b] && settled_q && $stable(
          weight
      ) && $stable(
          quantum
      );

      always_comb begin
        low_now = low_q;
        if (deficit_of(a) < low_now) low_now = deficit_of(a);
        if (deficit_of(b) < low_now) low_now = deficit_of(b);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q    <= 1'b0;
          start_a_q   <= '0;
          start_b_q   <= '0;
          service_a_q <= '0;
          service_b_q <= '0;
          low_q       <= '0;
        end else begin
          window_q <= both;
          if (both && !window_q) begin
            start_a_q <= deficit_of(a);
            start_b_q <= deficit_of(b);
            service_a_q <= wide_t'(nodes[a]) + (issue && issue_tenant == spt_tenant_t'(a) ? wide_t'(charge[a]) : 0);
            service_b_q <= wide_t'(nodes[b]) + (issue && issue_tenant == spt_tenant_t'(b) ? wide_t'(charge[b]) : 0);
            low_q <= deficit_of(a) < deficit_of(b) ? deficit_of(a) : deficit_of(b);
          end else if (both) begin
            service_a_q <= service_a_q + wide_t'(nodes[a]) +
                (issue && issue_tenant == spt_tenant_t'(a) ? wide_t'(charge[a]) : 0);
            service_b_q <= service_b_q + wide_t'(nodes[b]) +
                (issue && issue_tenant == spt_tenant_t'(b) ? wide_t'(charge[b]) : 0);
            low_q <= low_now;
          end
        end
      end

      assign balance = service_a_q * wide_t'(weight[b]) - service_b_q * wide_t'(weight[a]);
      assign accounted = wide_t'(weight[b]) * (start_a_q - deficit_of(
          a
      )) - wide_t'(weight[a]) * (start_b_q - deficit_of(
          b
      ));
      assign bound = 2 * wide_t'(quantum) * wide_t'(weight[a]) * wide_t'(weight[b]) -
          (low_now < 0 ? low_now : 0) * (wide_t'(weight[a]) + wide_t'(weight[b]));

      a_share_accounting :
      assert property (window_q && both |-> balance == accounted);
      a_share_bound :
      assert property (window_q && both |-> balance <= bound && -balance <= bound);
    end
  end

  c_replenish :
  cover property (replenish);

endmodule

bind spt_sched_drr spt_sched_drr_checker #(
    .ChargeW(ChargeW),
    .NodeW  (NodeW),
    .CreditW(CreditW)
) u_spt_sched_drr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .tenant_en   (tenant_en_i),
    .tenant_flush(tenant_flush_i),
    .weight      (weight_i),
    .quantum     (quantum_i),
    .contending  (contending_i),
    .charge      (charge_i),
    .nodes       (nodes_i),
    .issue       (issue_o),
    .issue_tenant(issue_tenant_o),
    .replenish   (replenish),
    .eligible    (eligible),
    .deficit     (deficit_q),
    .credit      (credit_q)
);

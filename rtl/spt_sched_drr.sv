module spt_sched_drr
  import spt_pkg::*;
#(
    parameter int unsigned ChargeW = 8,
    parameter int unsigned NodeW   = 5,
    parameter int unsigned CreditW = WeightW + QuantumW
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NumTenants-1:0]              tenant_en_i,
    input logic [NumTenants-1:0]              tenant_flush_i,
    input logic [NumTenants-1:0][WeightW-1:0] weight_i,
    input logic [  QuantumW-1:0]              quantum_i,

    input logic [NumTenants-1:0]              contending_i,
    input logic [NumTenants-1:0][ChargeW-1:0] charge_i,
    input logic [NumTenants-1:0][  NodeW-1:0] nodes_i,
    input logic                               slot_i,
    input logic                               ready_i,

    output logic        issue_o,
    output spt_tenant_t issue_tenant_o
);

  localparam int unsigned SumW = DeficitW + 1;
  localparam logic signed [SumW-1:0] DeficitMin = -(SumW'(1) <<< (DeficitW - 1));

  typedef logic signed [DeficitW-1:0] deficit_t;

  deficit_t    [NumTenants-1:0]              deficit_q;
  logic        [NumTenants-1:0][CreditW-1:0] credit_q;
  spt_tenant_t                               last_q;
  logic        [NumTenants-1:0]              eligible;
  logic                                      any_eligible;
  logic                                      any_contending;
  logic                                      replenish;
  logic                                      issue;
  spt_tenant_t                               pick;

  // eligibility and round-robin pick after the last issue
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      eligible[t] = contending_i[t] && deficit_q[t] > 0;
    end
    any_contending = |contending_i;
    issue          = slot_i && ready_i && any_eligible;
    replenish      = slot_i && any_contending && !any_eligible;
  end

  spt_rr_pick #(
      .Count   (NumTenants),
      .HoldLast(1'b1)
  ) u_pick (
      .request_i(eligible),
      .last_i   (last_q),
      .valid_o  (any_eligible),
      .index_o  (pick)
  );

  // one quantum per tenant and round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        credit_q[t] <= CreditW'(weight_i[t]) * CreditW'(quantum_i);
      end
    end
  end

  // deficit counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
      last_q    <= '0;
    end else begin
      if (issue) begin
        last_q <= pick;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic signed [SumW-1:0] spent;
        logic signed [SumW-1:0] charged;
        logic signed [SumW-1:0] topped;
        spent   = SumW'(deficit_q[t]) - SumW'($signed({1'b0, nodes_i[t]}));
        charged = spent - SumW'($signed({1'b0, charge_i[t]}));
        topped  = spent + SumW'($signed({1'b0, credit_q[t]}));
        if (tenant_flush_i[t]) begin
          deficit_q[t] <= '0;
        end else if (replenish && tenant_en_i[t]) begin
          deficit_q[t] <= spent >= 0 ? DeficitW'(credit_q[t]) :
              (topped < DeficitMin ? DeficitW'(DeficitMin) : DeficitW'(topped));
        end else if (issue && pick == spt_tenant_t'(t)) begin
          deficit_q[t] <= charged < DeficitMin ? DeficitW'(DeficitMin) : DeficitW'(charged);
        end else begin
          deficit_q[t] <= spent < DeficitMin ? DeficitW'(DeficitMin) : DeficitW'(spent);
        end
      end
    end
  end

  assign issue_o        = issue;
  assign issue_tenant_o = pick;

endmodule

module spt_qrd_arb
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic        [ NumTenants-1:0]              tenant_en_i,
    input  logic        [ NumTenants-1:0]              tenant_flush_i,
    input  logic        [ NumTenants-1:0][WeightW-1:0] weight_i,
    input  logic        [   QuantumW-1:0]              quantum_i,
    input  logic        [ NumTenants-1:0]              matrix_valid_i,
    input  logic        [ NumTenants-1:0]              slot_avail_i,
    input  logic        [ NumTenants-1:0]              busy_i,
    input  logic                                       load_idle_i,
    input  logic        [ NumTenants-1:0]              qbuf_free_i,
    input  logic                                       release_i,
    input  spt_tenant_t                                release_tenant_i,
    input  logic        [ NumTenants-1:0]              holdoff_set_i,
    output logic        [ NumTenants-1:0]              holdoff_o,
    input  logic                                       charge_i,
    input  spt_tenant_t                                charge_tenant_i,
    input  logic        [CycleCountW-1:0]              charge_cycles_i,
    output logic                                       grant_o,
    output spt_tenant_t                                grant_tenant_o
);

  localparam int unsigned HoldoffW = 2;
  localparam int unsigned QBufCountW = $clog2(QBuffers + 1);
  localparam int unsigned CreditW = WeightW + QuantumW;
  localparam logic signed [DeficitW-1:0] DeficitMin = {1'b1, {(DeficitW - 1) {1'b0}}};

  logic signed [  DeficitW-1:0] deficit_q      [NumTenants];
  logic        [QBufCountW-1:0] qbuf_count_q   [NumTenants];
  logic        [  HoldoffW-1:0] holdoff_q      [NumTenants];
  spt_tenant_t                  last_q;
  logic                         grant_q;
  spt_tenant_t                  grant_tenant_q;

  // contention and credit
  logic        [NumTenants-1:0] contend;
  logic        [NumTenants-1:0] credit;
  logic        [NumTenants-1:0] held_credit;

  // A tenant in its hold-off after a pop still counts against a refill while it has a matrix and
  // credit, because otherwise the refill caps its saved credit and hands the next group to a
  // tenant without credit, so groups alternate whatever the weights.
  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      contend[tenant] = matrix_valid_i[tenant] && slot_avail_i[tenant] &&
          qbuf_count_q[tenant] < QBufCountW'(QBuffers) && holdoff_q[tenant] == '0 &&
          !busy_i[tenant] && !tenant_flush_i[tenant];
      credit[tenant] = deficit_q[tenant] > 0;
      held_credit[tenant] = holdoff_q[tenant] != '0 && matrix_valid_i[tenant] && credit[tenant] &&
          !tenant_flush_i[tenant];
    end
  end

  // round robin after the last grant
  logic        [NumTenants-1:0] pick_request;
  logic                         pick_valid;
  spt_tenant_t                  pick;

  assign pick_request = contend & credit;

  spt_rr_pick #(
      .Count(NumTenants)
  ) u_pick (
      .request_i(pick_request),
      .last_i   (last_q),
      .valid_o  (pick_valid),
      .index_o  (pick)
  );

  logic decide;
  logic refill;

  assign decide = load_idle_i && !grant_q && pick_valid;
  assign refill = load_idle_i && !grant_q && !pick_valid && contend != '0 && held_credit == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q        <= 1'b0;
      grant_tenant_q <= '0;
      last_q         <= '0;
    end else begin
      grant_q <= decide;
      if (decide) begin
        grant_tenant_q <= pick;
        last_q         <= pick;
      end
    end
  end

  for (genvar tenant = 0; tenant < NumTenants; tenant++) begin : gen_tenant
    logic        [CreditW-1:0] quantum_credit;
    logic signed [ DeficitW:0] charged;
    logic signed [ DeficitW:0] refilled;

    // The product of weight and quantum is registered to keep the multiply off the deficit
    // update. A register write therefore reaches the refill one cycle later.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quantum_credit <= '0;
      end else begin
        quantum_credit <= CreditW'(weight_i[tenant]) * CreditW'(quantum_i);
      end
    end

    assign charged  = (DeficitW + 1)'(deficit_q[tenant]) - (DeficitW + 1)'(charge_cycles_i);
    assign refilled = (DeficitW + 1)'(deficit_q[tenant]) + (DeficitW + 1)'(quantum_credit);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q[tenant]    <= '0;
        qbuf_count_q[tenant] <= '0;
        holdoff_q[tenant]    <= '0;
      end else if (tenant_flush_i[tenant]) begin
        deficit_q[tenant]    <= '0;
        qbuf_count_q[tenant] <= '0;
        holdoff_q[tenant]    <= '0;
      end else begin
        if (charge_i && charge_tenant_i == TenantW'(tenant)) begin
          deficit_q[tenant] <= charged < (DeficitW + 1)'(DeficitMin) ? DeficitMin :
              DeficitW'(charged);
        end else if (refill && (tenant_en_i[tenant] || contend[tenant])) begin
          deficit_q[tenant] <= refilled > (DeficitW + 1)'(quantum_credit) ?
              DeficitW'(quantum_credit) : DeficitW'(refilled);
        end

        qbuf_count_q[tenant] <= qbuf_count_q[tenant] +
            QBufCountW'(decide && pick == TenantW'(tenant)) -
            QBufCountW'(release_i && release_tenant_i == TenantW'(tenant)) -
            QBufCountW'(qbuf_free_i[tenant]);

        if (holdoff_set_i[tenant]) begin
          holdoff_q[tenant] <= '1;
        end else if (holdoff_q[tenant] != '0) begin
          holdoff_q[tenant] <= holdoff_q[tenant] - HoldoffW'(1);
        end
      end
    end

    assign holdoff_o[tenant] = holdoff_q[tenant] != '0;
  end

  assign grant_o        = grant_q;
  assign grant_tenant_o = grant_tenant_q;

endmodule

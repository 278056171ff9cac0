module spt_rot_arb
  import spt_pkg::*;
#(
    parameter int unsigned Quantum = 32,
    parameter int unsigned ChargeW = 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic        [NumTenants-1:0]              flush_i,
    input  logic        [NumTenants-1:0][WeightW-1:0] weight_i,
    input  logic        [NumTenants-1:0]              req_i,
    input  logic        [NumTenants-1:0]              hold_i,
    input  logic        [NumTenants-1:0][ChargeW-1:0] layer_charge_i,
    input  logic        [NumTenants-1:0]              charge_one_i,
    output logic                                      gnt_valid_o,
    output spt_tenant_t                               gnt_tenant_o
);

  localparam int unsigned TopW = WeightW + $clog2(Quantum + 1);
  localparam int unsigned CountW = TopW + 2;

  typedef logic signed [CountW-1:0] deficit_t;

  deficit_t    [NumTenants-1:0] deficit_q;
  deficit_t    [NumTenants-1:0] deficit_d;
  spt_tenant_t                  last_q;
  logic        [NumTenants-1:0] positive;
  logic        [NumTenants-1:0] eligible;
  logic        [NumTenants-1:0] pool;
  logic                         replenish;
  logic                         gnt_valid;
  spt_tenant_t                  gnt_tenant;

  // eligibility and refill. a held tenant is not granted, but while it keeps a positive deficit
  // nobody is refilled, as if it were requesting.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      positive[t] = deficit_q[t] > deficit_t'(0);
    end
    eligible  = req_i & positive;
    replenish = |req_i && !(|eligible) && !(|(hold_i & positive));
    pool      = replenish ? req_i : eligible;
  end

  // round robin after the last grant
  spt_rr_pick #(
      .Count   (NumTenants),
      .HoldLast(1'b1)
  ) u_pick (
      .request_i(pool),
      .last_i   (last_q),
      .valid_o  (gnt_valid),
      .index_o  (gnt_tenant)
  );

  assign gnt_valid_o  = gnt_valid;
  assign gnt_tenant_o = gnt_tenant;

  // deficit update. the layer charge comes from flops, while charge_one_i rests on the input
  // element, so every charged value is formed ahead and charge_one_i and the grant only select.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      deficit_t top;
      deficit_t refilled;
      deficit_t capped;
      deficit_t kept_charged;
      deficit_t capped_charged;
      logic     granted;
      top = deficit_t'(weight_i[t]) * deficit_t'(Quantum);
      refilled = deficit_q[t] + top;
      capped = refilled < top ? refilled : top;
      kept_charged = charge_one_i[t] ? deficit_q[t] - deficit_t'(1) :
          deficit_q[t] - deficit_t'(layer_charge_i[t]);
      capped_charged = charge_one_i[t] ? capped - deficit_t'(1) :
          capped - deficit_t'(layer_charge_i[t]);
      granted = gnt_valid && gnt_tenant == spt_tenant_t'(t);
      if (flush_i[t]) begin
        deficit_d[t] = '0;
      end else if (replenish) begin
        deficit_d[t] = granted ? capped_charged : capped;
      end else begin
        deficit_d[t] = granted ? kept_charged : deficit_q[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
      last_q    <= '0;
    end else begin
      deficit_q <= deficit_d;
      if (gnt_valid) begin
        last_q <= gnt_tenant;
      end
    end
  end

endmodule

module spt_qrd_share_checker
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic        [ NumTenants-1:0] tenant_en_i,
    input logic        [ NumTenants-1:0] tenant_flush_i,
    input logic        [ NumTenants-1:0] matrix_valid_i,
    input logic        [ NumTenants-1:0] slot_avail_i,
    input logic        [ NumTenants-1:0] qbuf_free_i,
    input logic                          charge_i,
    input spt_tenant_t                   charge_tenant_i,
    input logic        [CycleCountW-1:0] charge_cycles_i,
    input logic                          grant_o,
    input spt_tenant_t                   grant_tenant_o
);

  // the front-end share test collects every grant and every charge
  import "DPI-C" function void spt_frontend_event(
    input int unit,
    input int kind,
    input int tenant,
    input int ready,
    input int cycles
  );

  localparam int unsigned UnitQrd = 0;
  localparam int unsigned KindGrant = 0;
  localparam int unsigned KindCharge = 1;

  // Q buffers reserved at the grant and given back by the rotation
  logic [NumTenants-1:0][1:0] reserved_q;
  logic [NumTenants-1:0]      ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (tenant_flush_i[t]) begin
          reserved_q[t] <= '0;
        end else begin
          reserved_q[t] <= reserved_q[t] + 2'(grant_o && grant_tenant_o == spt_tenant_t'(t)) -
              2'(qbuf_free_i[t] && reserved_q[t] != '0);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      ready[t] = tenant_en_i[t] && !tenant_flush_i[t] && matrix_valid_i[t] && slot_avail_i[t] &&
          reserved_q[t] < 2'(QBuffers);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (grant_o) begin
        spt_frontend_event(UnitQrd, KindGrant, int'(grant_tenant_o), int'(ready), 0);
      end
      if (charge_i) begin
        spt_frontend_event(UnitQrd, KindCharge, int'(charge_tenant_i), int'(ready),
                           int'(charge_cycles_i));
      end
    end
  end

endmodule

bind spt_qrd_arb spt_qrd_share_checker u_spt_qrd_share_checker (.*);

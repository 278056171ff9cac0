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
    input logic                          release_i,
    input spt_tenant_t                   release_tenant_i,
    input logic        [ NumTenants-1:0] busy_i,
    input logic                          charge_i,
    input spt_tenant_t                   charge_tenant_i,
    input logic        [CycleCountW-1:0] charge_cycles_i,
    input logic                          grant_o,
    input spt_tenant_t                   grant_tenant_o,
    input logic                          refill
);

  // the front-end share test collects every grant, charge and refill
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
  localparam int unsigned KindRefill = 3;

  localparam int unsigned ReservedW = $clog2(QBuffers + 1);

  // Q buffers reserved at the grant and given back by the rotation, or by a group dropped for want
  // of an R slot before it started
  logic [NumTenants-1:0][ReservedW-1:0] reserved_q;
  logic [NumTenants-1:0]                ready;
  logic [NumTenants-1:0]                qbuf_room;
  logic [NumTenants-1:0]                enabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (tenant_flush_i[t]) begin
          reserved_q[t] <= '0;
        end else begin
          reserved_q[t] <= reserved_q[t] +
              ReservedW'(grant_o && grant_tenant_o == spt_tenant_t'(t)) -
              ReservedW'(release_i && release_tenant_i == spt_tenant_t'(t)) -
              ReservedW'(qbuf_free_i[t]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      enabled[t] = tenant_en_i[t] && !tenant_flush_i[t];
      qbuf_room[t] = reserved_q[t] < ReservedW'(QBuffers);
      ready[t] = enabled[t] && matrix_valid_i[t] && slot_avail_i[t] && qbuf_room[t];
    end
  end

  // a buffer is given back only after its grant
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    a_return_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n || tenant_flush_i[t])
        qbuf_free_i[t] || (release_i && release_tenant_i == spt_tenant_t'(t)) |->
        reserved_q[t] != '0);
  end

  // the ready bits, then a nibble each for the matrix, the slot, the q buffer room and busy_i
  logic [5*NumTenants-1:0] status;

  assign status = {busy_i, qbuf_room, slot_avail_i, matrix_valid_i, ready};

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (grant_o) begin
        spt_frontend_event(UnitQrd, KindGrant, int'(grant_tenant_o), int'(status), 0);
      end
      if (charge_i) begin
        spt_frontend_event(UnitQrd, KindCharge, int'(charge_tenant_i), int'(status),
                           int'(charge_cycles_i));
      end
      if (refill) begin
        spt_frontend_event(UnitQrd, KindRefill, 0, int'(status), int'(enabled));
      end
    end
  end

endmodule

bind spt_qrd_arb spt_qrd_share_checker u_spt_qrd_share_checker (.*);

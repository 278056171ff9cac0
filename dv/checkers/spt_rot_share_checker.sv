module spt_rot_share_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush,

    input logic                         q_commit,
    input spt_tenant_t                  q_commit_tenant,
    input logic        [NumTenants-1:0] qbuf_free,
    input logic        [NumTenants-1:0] elem_valid,
    input logic                         vec_valid,
    input spt_tenant_t                  vec_tenant,
    input logic        [NumTenants-1:0] vec_pop,

    input logic        [NumTenants-1:0] want_release,
    input logic        [NumTenants-1:0] want_load,
    input logic                         gnt_valid,
    input spt_tenant_t                  gnt_tenant,
    input logic                         replenish
);

  import "DPI-C" function void spt_frontend_event(
    input int unit,
    input int kind,
    input int tenant,
    input int ready,
    input int cycles
  );

  localparam int unsigned UnitRot = 1;
  localparam int unsigned KindGrant = 0;
  localparam int unsigned KindRelease = 2;
  localparam int unsigned KindRefill = 3;

  localparam int unsigned CompleteW = $clog2(QBuffers + 1);

  // complete Q buffers and vector credits of each tenant, counted at the unit's ports
  logic [NumTenants-1:0][CompleteW-1:0] complete_q;
  logic [NumTenants-1:0][VecFifoW:0] credit_q;
  logic [NumTenants-1:0] head;
  logic [NumTenants-1:0] requested;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
      for (int unsigned t = 0; t < NumTenants; t++) credit_q[t] <= (VecFifoW + 1)'(VecFifoDepth);
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush[t]) begin
          complete_q[t] <= '0;
          credit_q[t]   <= (VecFifoW + 1)'(VecFifoDepth);
        end else begin
          complete_q[t] <= complete_q[t] +
              CompleteW'(q_commit && q_commit_tenant == spt_tenant_t'(t)) -
              CompleteW'(qbuf_free[t] && complete_q[t] != '0);
          credit_q[t] <= credit_q[t] + (VecFifoW + 1)'(vec_pop[t]) -
              (VecFifoW + 1)'(vec_valid && vec_tenant == spt_tenant_t'(t));
        end
      end
    end
  end

  // the head, the complete Q buffers, the credits and the unit's own requests, a nibble each
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      head[t] = !flush[t] && elem_valid[t];
      requested[t] = want_release[t] || want_load[t];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && (gnt_valid || replenish)) begin
      logic [NumTenants-1:0] complete;
      logic [NumTenants-1:0] credited;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        complete[t] = complete_q[t] != '0;
        credited[t] = credit_q[t] != '0;
      end
      if (replenish) begin
        spt_frontend_event(UnitRot, KindRefill, 0, int'({requested, credited, complete, head}), 0);
      end
      if (gnt_valid) begin
        spt_frontend_event(UnitRot, want_release[gnt_tenant] ? KindRelease : KindGrant,
                           int'(gnt_tenant), int'({requested, credited, complete, head}), 0);
      end
    end
  end

endmodule

bind spt_rot spt_rot_share_checker u_spt_rot_share_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (cfg_i.tenant_flush),
    .q_commit       (qrd_rot_q_commit_i),
    .q_commit_tenant(qrd_rot_q_commit_tenant_i),
    .qbuf_free      (rot_qrd_qbuf_free_o),
    .elem_valid     (ing_rot_elem_valid_i),
    .vec_valid      (rot_sto_vec_valid_o),
    .vec_tenant     (rot_sto_vec_tenant_o),
    .vec_pop        (sto_vec_pop_i),
    .want_release   (want_release),
    .want_load      (want_load),
    .gnt_valid      (gnt_valid),
    .gnt_tenant     (gnt_tenant),
    .replenish      (u_arb.replenish)
);

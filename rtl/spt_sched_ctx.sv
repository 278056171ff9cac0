module spt_sched_ctx
  import spt_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NumTenants-1:0]                tenant_en_i,
    input logic [NumTenants-1:0][CtxQuotaW-1:0] ctx_quota_i,
    input logic [NumTenants-1:0]                tenant_flush_i,

    input logic [NumEngines-1:0]               free_valid_i,
    input logic [NumEngines-1:0][ContextW-1:0] free_ctx_i,

    input logic        alloc_i,
    input spt_tenant_t alloc_tenant_i,

    input logic                start_valid_i,
    input logic [ EngineW-1:0] start_engine_i,
    input logic [ContextW-1:0] start_ctx_i,

    output logic [   EngineW-1:0]                best_engine_o,
    output logic [  ContextW-1:0]                best_ctx_o,
    output logic                                 any_free_o,
    output logic [NumTenants-1:0]                quota_ok_o,
    output logic                                 pool_ok_o,
    output logic [NumTenants-1:0][CtxQuotaW-1:0] held_o
);

  localparam int unsigned FreeCountW = $clog2(NumContexts + 1);
  localparam int unsigned ReleaseW = $clog2(NumEngines + 1);
  localparam int unsigned QuotaSumW = CtxQuotaW + TenantW + 1;
  localparam int unsigned Levels = EngineW;

  // engine candidate carried through the choice tree
  typedef struct packed {
    logic [FreeCountW-1:0] count;
    logic [EngineW-1:0]    engine;
    logic [ContextW-1:0]   ctx;
  } engine_pick_t;

  logic         [NumEngines-1:0]                  free_valid_q;
  logic         [NumEngines-1:0][   ContextW-1:0] free_ctx_q;
  logic         [NumEngines-1:0][NumContexts-1:0] free_map_q;
  spt_tenant_t  [NumEngines-1:0][NumContexts-1:0] owner_q;
  logic         [NumTenants-1:0][  CtxQuotaW-1:0] held_q;
  logic         [NumTenants-1:0][   ReleaseW-1:0] release_count;
  logic         [NumEngines-1:0][NumContexts-1:0] release_map;
  logic         [NumEngines-1:0][NumContexts-1:0] alloc_map;
  logic         [NumEngines-1:0][NumContexts-1:0] started_q;
  logic         [NumEngines-1:0][NumContexts-1:0] cancel_map;
  logic                                           cancel;
  spt_tenant_t                                    cancel_tenant;
  engine_pick_t [      Levels:0][ NumEngines-1:0] pick_tree;
  engine_pick_t                                   best_q;
  logic         [NumTenants-1:0]                  quota_ok_q;
  logic                                           pool_ok_q;
  logic         [ QuotaSumW-1:0]                  quota_sum;
  logic         [ QuotaSumW-1:0]                  pool_size;
  logic         [ QuotaSumW-1:0]                  pool_used;

  // free reports, registered at the boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        free_valid_q[e] <= free_valid_i[e] && e < EngineCount;
      end
    end
  end

  always_ff @(posedge clk) begin
    free_ctx_q <= free_ctx_i;
  end

  // release and allocation maps
  always_comb begin
    release_map   = '0;
    alloc_map     = '0;
    release_count = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      if (free_valid_q[e]) begin
        release_map[e][free_ctx_q[e]] = 1'b1;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (free_valid_q[e] && owner_q[e][free_ctx_q[e]] == spt_tenant_t'(t)) begin
          release_count[t] = release_count[t] + 1'b1;
        end
      end
    end
    if (alloc_i) begin
      alloc_map[best_q.engine][best_q.ctx] = 1'b1;
    end
  end

  // contexts whose header has reached the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      if (start_valid_i) begin
        started_q[start_engine_i][start_ctx_i] <= 1'b1;
      end
      if (alloc_i) begin
        started_q[best_q.engine][best_q.ctx] <= 1'b0;
      end
    end
  end

  // The store drops the load of a tenant entering reset before its header leaves, and the engine
  // never hears of that context. Such contexts are taken back here, one a cycle, lowest first.
  always_comb begin
    cancel_map    = '0;
    cancel        = 1'b0;
    cancel_tenant = '0;
    for (int e = NumEngines - 1; e >= 0; e--) begin
      for (int c = NumContexts - 1; c >= 0; c--) begin
        if (!free_map_q[e][c] && !started_q[e][c] && tenant_flush_i[owner_q[e][c]] &&
            e < int'(EngineCount)) begin
          cancel_map       = '0;
          cancel_map[e][c] = 1'b1;
          cancel           = 1'b1;
          cancel_tenant    = owner_q[e][c];
        end
      end
    end
  end

  // context bitmap, owners and held counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < NumEngines; e++) begin
        free_map_q[e] <= e < EngineCount ? '1 : '0;
      end
      owner_q <= '0;
      held_q  <= '0;
    end else begin
      free_map_q <= (free_map_q | release_map | cancel_map) & ~alloc_map;
      if (alloc_i) begin
        owner_q[best_q.engine][best_q.ctx] <= alloc_tenant_i;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        held_q[t] <= held_q[t] + CtxQuotaW'(alloc_i && alloc_tenant_i == spt_tenant_t'(t)) -
            CtxQuotaW'(release_count[t]) - CtxQuotaW'(cancel && cancel_tenant == spt_tenant_t'(t));
      end
    end
  end

  // engine with the most free contexts, lowest index on a tie
  for (genvar e = 0; e < NumEngines; e++) begin : g_leaf
    always_comb begin
      pick_tree[0][e].count  = '0;
      pick_tree[0][e].engine = EngineW'(e);
      pick_tree[0][e].ctx    = '0;
      for (int c = NumContexts - 1; c >= 0; c--) begin
        if (free_map_q[e][c]) begin
          pick_tree[0][e].count = pick_tree[0][e].count + 1'b1;
          pick_tree[0][e].ctx   = ContextW'(c);
        end
      end
    end
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    for (genvar node = 0; node < NumEngines; node++) begin : g_node
      if (node < (NumEngines >> (level + 1))) begin : g_pair
        assign pick_tree[level+1][node] =
            pick_tree[level][2*node].count >= pick_tree[level][2*node+1].count ?
            pick_tree[level][2*node] : pick_tree[level][2*node+1];
      end else begin : g_unused
        assign pick_tree[level+1][node] = '0;
      end
    end
  end

  // lendable pool
  always_comb begin
    quota_sum = '0;
    pool_used = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (tenant_en_i[t]) begin
        quota_sum = quota_sum + QuotaSumW'(ctx_quota_i[t]);
      end
      if (held_q[t] > ctx_quota_i[t]) begin
        pool_used = pool_used + QuotaSumW'(held_q[t] - ctx_quota_i[t]);
      end
    end
    pool_size = quota_sum < QuotaSumW'(TotalContexts) ? QuotaSumW'(TotalContexts) - quota_sum : '0;
  end

  // choices seen by the next decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q     <= '0;
      quota_ok_q <= '0;
      pool_ok_q  <= 1'b0;
    end else begin
      best_q    <= pick_tree[Levels][0];
      pool_ok_q <= pool_used < pool_size;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        quota_ok_q[t] <= held_q[t] < ctx_quota_i[t];
      end
    end
  end

  assign best_engine_o = best_q.engine;
  assign best_ctx_o    = best_q.ctx;
  assign any_free_o    = best_q.count != '0;
  assign quota_ok_o    = quota_ok_q;
  assign pool_ok_o     = pool_ok_q;
  assign held_o        = held_q;

endmodule

module spt_sched_ctx_checker
  import spt_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic        [NumEngines-1:0]                  free_valid_q,
    input logic        [NumEngines-1:0][   ContextW-1:0] free_ctx_q,
    input logic        [NumEngines-1:0][NumContexts-1:0] free_map_q,
    input logic                                          alloc,
    input logic        [   EngineW-1:0]                  best_engine,
    input logic        [  ContextW-1:0]                  best_ctx,
    input logic                                          any_free,
    input logic        [NumTenants-1:0][  CtxQuotaW-1:0] held,
    input logic        [NumTenants-1:0]                  tenant_flush,
    input logic                                          start_valid,
    input logic        [   EngineW-1:0]                  start_engine,
    input logic        [  ContextW-1:0]                  start_ctx,
    input logic        [NumEngines-1:0][NumContexts-1:0] started_q,
    input spt_tenant_t [NumEngines-1:0][NumContexts-1:0] owner_q,
    input logic        [NumEngines-1:0][NumContexts-1:0] cancel_map,
    input logic                                          cancel
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every context is either free or held by exactly one tenant
  logic [15:0] free_total;
  logic [15:0] held_total;
  logic [NumContexts:0] best_count;
  logic [NumContexts:0] max_count;

  // the engine choice is made on the free map of the cycle before
  logic [NumEngines-1:0][NumContexts-1:0] free_map_prev_q;

  always_ff @(posedge clk) begin
    free_map_prev_q <= free_map_q;
  end

  always_comb begin
    free_total = '0;
    held_total = '0;
    max_count  = '0;
    for (int unsigned e = 0; e < NumEngines; e++) begin
      free_total += 16'($countones(free_map_q[e]));
      if ((NumContexts + 1)'($countones(free_map_prev_q[e])) > max_count) begin
        max_count = (NumContexts + 1)'($countones(free_map_prev_q[e]));
      end
    end
    for (int unsigned t = 0; t < NumTenants; t++) begin
      held_total += 16'(held[t]);
    end
    best_count = (NumContexts + 1)'($countones(free_map_prev_q[best_engine]));
  end

  a_conservation :
  assert property (free_total + held_total == 16'(EngineCount * NumContexts));

  // allocation takes a free context of the engine with the most free contexts
  a_alloc_free :
  assert property (alloc |-> free_map_q[best_engine][best_ctx] && any_free);
  a_alloc_engine :
  assert property (alloc |-> 32'(best_engine) < EngineCount);
  a_alloc_lowest :
  assert property (alloc |-> (free_map_prev_q[best_engine] & ((NumContexts)'(1) << best_ctx) - 1'b1) == '0);
  a_alloc_most :
  assert property (alloc |-> best_count == max_count);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    a_free_busy :
    assert property (free_valid_q[e] |-> !free_map_q[e][free_ctx_q[e]]);
    if (e >= EngineCount) begin : g_absent
      a_absent :
      assert property (free_map_q[e] == '0 && !free_valid_q[e]);
    end
  end

  // a header reaches an allocated context once, and only a context no header reached is taken back
  a_start_allocated :
  assert property (start_valid |-> !free_map_q[start_engine][start_ctx] &&
                   !started_q[start_engine][start_ctx]);
  a_cancel_one :
  assert property (cancel == (cancel_map != '0) && $onehot0(cancel_map));
  a_cancel_rule :
  assert property ((cancel_map & (free_map_q | started_q)) == '0);
  for (genvar e = 0; e < EngineCount; e++) begin : g_cancel
    for (genvar c = 0; c < NumContexts; c++) begin : g_context
      a_cancel_flushed :
      assert property (cancel_map[e][c] |-> tenant_flush[owner_q[e][c]]);
      a_cancel_progress :
      assert property (!free_map_q[e][c] && !started_q[e][c] && tenant_flush[owner_q[e][c]] |->
                       cancel);
    end
  end

  c_cancel :
  cover property (cancel);
  c_engine_full :
  cover property (free_map_q[0] == '0);

endmodule

bind spt_sched_ctx spt_sched_ctx_checker #(
    .EngineCount(EngineCount)
) u_spt_sched_ctx_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .free_valid_q(free_valid_q),
    .free_ctx_q  (free_ctx_q),
    .free_map_q  (free_map_q),
    .alloc       (alloc_i),
    .best_engine (best_engine_o),
    .best_ctx    (best_ctx_o),
    .any_free    (any_free_o),
    .held        (held_q),
    .tenant_flush(tenant_flush_i),
    .start_valid (start_valid_i),
    .start_engine(start_engine_i),
    .start_ctx   (start_ctx_i),
    .started_q   (started_q),
    .owner_q     (owner_q),
    .cancel_map  (cancel_map),
    .cancel      (cancel)
);

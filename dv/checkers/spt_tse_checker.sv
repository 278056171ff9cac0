module spt_tse_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the flush bits are checked
    input spt_cfg_t                              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [ NumTenants-1:0]      sch_eng_credit_i,
    input logic           [NumContexts-1:0]      flush_hit_q,
    input logic           [NumContexts-1:0]      credit_hit_q,
    input logic           [   ContextW-1:0]      last_issue_q,
    input spt_ctx_phase_e                        phase_q                 [NumContexts],
    input logic                                  busy_q                  [NumContexts],
    input spt_load_hdr_t                         hdr_q                   [NumContexts],
    input logic           [    BudgetW-1:0]      nodes_q                 [NumContexts],
    input logic           [     LevelW-1:0]      depth_q                 [NumContexts],
    input spt_tse_level_t                        level_q                 [NumContexts],
    input logic           [  MaxLayers-1:0][1:0] qam_q                   [NumContexts],
    input logic                                  constrained_q           [NumContexts],
    input logic           [     LevelW-1:0]      con_depth_q             [NumContexts],
    input logic           [  PamPoints-1:0]      con_mask_q              [NumContexts],
    input logic           [    RadiusW-1:0]      radius_q                [NumContexts],
    input logic           [NumContexts-1:0]      free_pending_q,
    input logic           [NumContexts-1:0]      kill_now,
    input logic                                  killed_q                [NumContexts],
    input logic           [NumContexts-1:0]      free_set,
    input logic           [ NumTenants-1:0]      eng_csr_flush_done_o,
    input logic                                  hdr_valid,
    input logic           [   ContextW-1:0]      hdr_ctx,
    input logic                                  last_valid,
    input logic           [   ContextW-1:0]      last_ctx,
    input logic                                  copy_done,
    input logic           [   ContextW-1:0]      copy_ctx,
    input logic                                  row_wen,
    input logic           [   RowAddrW-1:0]      row_waddr,
    input spt_tse_row_t                          row_even_wdata,
    input spt_tse_row_t                          row_odd_wdata,
    input logic                                  issue_valid,
    input logic           [   ContextW-1:0]      issue_ctx,
    input logic                                  wb_valid,
    input spt_tse_op_t                           wb_op,
    input spt_tse_child_t                        wb_child,
    input logic                                  wb_live,
    input logic           [   ContextW-1:0]      wb_ctx,
    input logic           [    MetricW-1:0]      wb_dist,
    input logic           [    MetricW-1:0]      wb_metric,
    input logic                                  wb_prune,
    input logic                                  wb_reject,
    input logic                                  apri_wen,
    input logic           [   ContextW-1:0]      apri_ctx,
    input spt_apri_row_t                         apri_block,
    input logic                                  wb_leaf_taken,
    input logic                                  list_insert,
    input logic                                  list_radius_valid,
    input logic           [   ContextW-1:0]      list_radius_ctx,
    input logic           [    RadiusW-1:0]      list_radius,
    input logic                                  eng_sch_node_valid_o,
    input logic                                  eng_sch_ctx_free_valid_o,
    input logic           [   ContextW-1:0]      eng_sch_ctx_free_ctx_o,
    input logic                                  rts_tse_init_done_i,
    input logic           [   ContextW-1:0]      rts_tse_init_ctx_i,
    input logic                                  rts_tse_start_done_i,
    input logic           [   ContextW-1:0]      rts_tse_start_ctx_i,
    input logic                                  llr_tse_done_i,
    input logic           [   ContextW-1:0]      llr_tse_done_ctx_i
);

  logic [NumTenants-1:0] flush_prev_q;
  logic [NumTenants-1:0] credit_prev_q;
  logic [NumContexts-1:0] expand_ok;
  logic [NumContexts-1:0] expand_credit;
  logic [NumContexts-1:0] group;
  logic skipped;

  // load beats reach a context in the right phase
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> phase_q[hdr_ctx] == CtxFree)
  else $error("header beat for context %0d in phase %0d", hdr_ctx, phase_q[hdr_ctx]);

  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> phase_q[last_ctx] == CtxLoad)
  else $error("last load beat for context %0d in phase %0d", last_ctx, phase_q[last_ctx]);

  assert property (@(posedge clk) disable iff (!rst_n) copy_done |-> phase_q[copy_ctx] == CtxCopy)
  else $error("row copy done for context %0d in phase %0d", copy_ctx, phase_q[copy_ctx]);

  // row words carry zero Rs entries at and past their element's layer count
  logic [ContextW-1:0] row_ctx;

  assign row_ctx = row_waddr[RowAddrW-1-:ContextW];

  for (genvar j = 0; j < RowSlots; j++) begin : gen_row_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        row_wen && LayerCountW'(j + 1) >= hdr_q[row_ctx].job.layers |->
        row_even_wdata.rs[j] == '0 && row_odd_wdata.rs[j] == '0)
    else $error("row of context %0d carries Rs entry %0d past its layers", row_ctx, j);
  end

  // one expansion in flight per context
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> phase_q[issue_ctx] == CtxSearch && !busy_q[issue_ctx]);

  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |=> eng_sch_node_valid_o);

  assert property (@(posedge clk) disable iff (!rst_n) !issue_valid |=> !eng_sch_node_valid_o);

  // search state stays inside the tree and the budget
  for (genvar c = 0; c < NumContexts; c++) begin : gen_context
    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] == CtxSearch |-> {1'b0, depth_q[c]} < {hdr_q[c].job.layers, 1'b0})
    else $error("context %0d depth %0d outside the tree", c, depth_q[c]);

    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] inside {CtxSearch, CtxInit, CtxStart, CtxOut} |-> nodes_q[c] <= hdr_q[c].job.budget)
    else $error("context %0d spent %0d nodes of %0d", c, nodes_q[c], hdr_q[c].job.budget);

    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] == CtxSearch && !busy_q[c] |-> nodes_q[c] < hdr_q[c].job.budget)
    else $error("context %0d waits to expand with the budget spent", c);

    assert property (@(posedge clk) disable iff (!rst_n) kill_now[c] |=> phase_q[c] inside {CtxFree, CtxCopy});

    // registered issue fields match the context's depth, orders and constraint
    spt_tse_level_t level_expected;
    logic [LayerW-1:0] layer_expected;

    always_comb begin
      layer_expected = LayerW'(hdr_q[c].job.layers - 1'b1) - LayerW'(depth_q[c] >> 1);
      level_expected.layer = layer_expected;
      level_expected.qam = spt_qam_e'(qam_q[c][layer_expected]);
      level_expected.leaf = {1'b0, depth_q[c]} == {hdr_q[c].job.layers, 1'b0} - 1'b1;
      level_expected.allowed = pam_mask(spt_qam_e'(qam_q[c][layer_expected]));
      if (constrained_q[c] && con_depth_q[c] == depth_q[c]) begin
        level_expected.allowed = level_expected.allowed & con_mask_q[c];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] inside {CtxSearch, CtxInit, CtxStart, CtxOut} |-> level_q[c] == level_expected)
    else $error("context %0d level %h, expected %h", c, level_q[c], level_expected);

    // a killed context waits in its copy and never searches again
    assert property (@(posedge clk) disable iff (!rst_n) killed_q[c] |-> phase_q[c] inside {CtxFree, CtxCopy})
    else $error("killed context %0d in phase %0d", c, phase_q[c]);

    assert property (@(posedge clk) disable iff (!rst_n) free_set[c] |-> !free_pending_q[c])
    else $error("context %0d freed twice", c);

    assert property (@(posedge clk) disable iff (!rst_n) free_set[c] |=> phase_q[c] == CtxFree);

    // flush and credit of the context's own tenant, one cycle old
    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] != CtxFree |-> flush_hit_q[c] == flush_prev_q[hdr_q[c].tenant])
    else $error("context %0d flush flag of the wrong tenant or cycle", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[c] != CtxFree |-> credit_hit_q[c] == credit_prev_q[hdr_q[c].tenant])
    else $error("context %0d credit flag of the wrong tenant or cycle", c);
  end

  // issue order: credited contexts first, then the rest, each round-robin after the last issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_prev_q  <= '0;
      credit_prev_q <= '0;
    end else begin
      flush_prev_q  <= cfg_i.tenant_flush;
      credit_prev_q <= sch_eng_credit_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      expand_ok[c]     = phase_q[c] == CtxSearch && !busy_q[c] && !kill_now[c];
      expand_credit[c] = expand_ok[c] && credit_hit_q[c];
    end
    group   = expand_credit != '0 ? expand_credit : expand_ok;
    skipped = 1'b0;
    for (int offset = 1; offset < NumContexts; offset++) begin
      logic [ContextW-1:0] between;
      between = last_issue_q + ContextW'(offset);
      if (between == issue_ctx) break;
      if (group[between]) skipped = 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) expand_ok != '0 |-> issue_valid)
  else $error("a context was ready to expand and none issued");

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> !kill_now[issue_ctx] && group[issue_ctx] && !skipped)
  else $error("context %0d issued out of the credit and round-robin order", issue_ctx);

  cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid && credit_hit_q[issue_ctx] && (expand_ok & ~credit_hit_q) != '0);

  cover property (@(posedge clk) disable iff (!rst_n) issue_valid && !credit_hit_q[issue_ctx]);

  // the radius only shrinks in the list phase, and a taken leaf is inside it
  assert property (@(posedge clk) disable iff (!rst_n)
      list_radius_valid && phase_q[list_radius_ctx] == CtxSearch |->
      list_radius <= radius_q[list_radius_ctx]);

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_leaf_taken |-> {1'b0, wb_metric} < radius_q[wb_ctx]);

  assert property (@(posedge clk) disable iff (!rst_n) list_insert |-> wb_live && !wb_prune);

  // the penalty is never negative, an unflagged element has none, and a child inside the radius
  // by distance alone is the only one that can be rejected
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_metric >= wb_dist);

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_live && !hdr_q[wb_ctx].job.apri |-> wb_metric == wb_dist)
  else $error("context %0d has a penalty without a-priori bytes", wb_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) wb_reject |-> !wb_prune);

  // an unflagged element's block is zero, and a block is written while its context is copied
  assert property (@(posedge clk) disable iff (!rst_n)
      apri_wen |-> phase_q[apri_ctx] == CtxCopy && (hdr_q[apri_ctx].job.apri || apri_block == '0));

  cover property (@(posedge clk) disable iff (!rst_n) wb_live && wb_reject && wb_op.leaf);

  cover property (@(posedge clk) disable iff (!rst_n) wb_live && wb_reject && !wb_op.leaf);

  // the partial-distance pipeline holds increments for constellation points only
  logic [PamPoints-1:0] wb_points;

  assign wb_points = pam_mask(wb_op.qam);

  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_points[wb_child.index])
  else $error("child %0d outside the constellation of context %0d", wb_child.index, wb_ctx);

  // answers of the repeated-tree search and the llr reach the phase that asked
  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_init_done_i |-> phase_q[rts_tse_init_ctx_i] inside {CtxInit, CtxFree});

  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_start_done_i |-> phase_q[rts_tse_start_ctx_i] inside {CtxStart, CtxFree});

  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tse_done_i |-> phase_q[llr_tse_done_ctx_i] inside {CtxOut, CtxFree});

  // flush done only once the tenant holds no context
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic held;

    always_comb begin
      held = 1'b0;
      for (int c = 0; c < NumContexts; c++) begin
        if ((phase_q[c] != CtxFree || free_pending_q[c]) && hdr_q[c].tenant == TenantW'(t)) begin
          held = 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) eng_csr_flush_done_o[t] |-> !held)
    else $error("flush done of tenant %0d while it holds a context", t);
  end

  // a context is reported free once, while it is free
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_sch_ctx_free_valid_o |-> phase_q[eng_sch_ctx_free_ctx_o] == CtxFree &&
      !free_pending_q[eng_sch_ctx_free_ctx_o]);

endmodule

bind spt_tse spt_tse_checker u_spt_tse_checker (
    .flush_hit_q   (u_ctx.flush_hit_q),
    .credit_hit_q  (u_ctx.credit_hit_q),
    .last_issue_q  (u_ctx.last_issue_q),
    .phase_q       (u_ctx.phase_q),
    .busy_q        (u_ctx.busy_q),
    .hdr_q         (u_ctx.hdr_q),
    .nodes_q       (u_ctx.nodes_q),
    .depth_q       (u_ctx.depth_q),
    .level_q       (u_ctx.level_q),
    .qam_q         (u_ctx.qam_q),
    .constrained_q (u_ctx.constrained_q),
    .con_depth_q   (u_ctx.con_depth_q),
    .con_mask_q    (u_ctx.con_mask_q),
    .radius_q      (u_ctx.radius_q),
    .free_pending_q(u_ctx.free_pending_q),
    .kill_now      (u_ctx.kill_now),
    .killed_q      (u_ctx.killed_q),
    .free_set      (u_ctx.free_set),
    .wb_live       (u_ctx.wb_live),
    .wb_ctx        (u_ctx.wb_ctx),
    .wb_prune      (u_ctx.wb_prune),
    .wb_reject     (u_ctx.wb_reject),
    .wb_leaf_taken (u_ctx.wb_leaf_taken),
    .*
);

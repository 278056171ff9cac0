module spt_tse_ctx
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic           [NumTenants-1:0]      cfg_tenant_flush_i,
    input  logic           [NumTenants-1:0]      sch_eng_credit_i,
    input  logic                                 load_ctx_hdr_valid_i,
    input  logic           [  ContextW-1:0]      load_ctx_hdr_ctx_i,
    input  spt_load_hdr_t                        load_ctx_hdr_i,
    input  logic                                 load_ctx_last_valid_i,
    input  logic           [  ContextW-1:0]      load_ctx_last_ctx_i,
    input  logic                                 load_ctx_copy_done_i,
    input  logic           [  ContextW-1:0]      load_ctx_copy_ctx_i,
    input  logic                                 load_row_wen_i,
    input  logic           [  RowAddrW-1:0]      load_row_waddr_i,
    input  spt_tse_row_t                         load_row_even_i,
    input  spt_tse_row_t                         load_row_odd_i,
    output logic                                 ctx_pd_issue_valid_o,
    output logic           [  ContextW-1:0]      ctx_pd_issue_ctx_o,
    output spt_tse_op_t                          ctx_pd_issue_op_o,
    output logic signed    [ SymValueW-1:0]      ctx_pd_issue_sym_re_o   [   RowSlots],
    output logic signed    [ SymValueW-1:0]      ctx_pd_issue_sym_im_o   [   RowSlots],
    output spt_tse_row_t                         ctx_pd_row_even_o,
    output spt_tse_row_t                         ctx_pd_row_odd_o,
    output logic           [   MetricW-1:0]      ctx_pd_dist_o,
    input  logic                                 pd_ctx_valid_i,
    input  spt_tse_op_t                          pd_ctx_op_i,
    input  spt_tse_child_t                       pd_ctx_child_i,
    input  logic           [   MetricW-1:0]      pd_ctx_dist_i,
    input  logic           [   MetricW-1:0]      pd_ctx_metric_i,
    output logic                                 ctx_list_insert_valid_o,
    output logic           [     PathW-1:0]      ctx_list_insert_path_o,
    input  logic                                 list_ctx_radius_valid_i,
    input  logic           [  ContextW-1:0]      list_ctx_radius_ctx_i,
    input  logic           [   RadiusW-1:0]      list_ctx_radius_i,
    output logic                                 eng_sch_node_valid_o,
    output spt_tenant_t                          eng_sch_node_tenant_o,
    output logic                                 eng_sch_ctx_free_valid_o,
    output logic           [  ContextW-1:0]      eng_sch_ctx_free_ctx_o,
    output logic           [NumTenants-1:0]      eng_csr_flush_done_o,
    output spt_ctx_phase_e                       tse_phase_o             [NumContexts],
    output logic                                 tse_kill_o              [NumContexts],
    output spt_load_hdr_t                        tse_hdr_o               [NumContexts],
    output logic           [ MaxLayers-1:0][1:0] tse_qam_o               [NumContexts],
    output logic                                 tse_exhausted_o         [NumContexts],
    output logic                                 tse_rts_leaf_valid_o,
    output logic           [  ContextW-1:0]      tse_rts_leaf_ctx_o,
    output logic           [   MetricW-1:0]      tse_rts_leaf_metric_o,
    output logic           [     PathW-1:0]      tse_rts_leaf_path_o,
    input  logic                                 rts_tse_init_done_i,
    input  logic           [  ContextW-1:0]      rts_tse_init_ctx_i,
    input  logic                                 rts_tse_start_done_i,
    input  logic           [  ContextW-1:0]      rts_tse_start_ctx_i,
    input  logic                                 rts_tse_start_search_i,
    input  logic           [    LevelW-1:0]      rts_tse_start_depth_i,
    input  logic           [ PamPoints-1:0]      rts_tse_start_mask_i,
    input  logic           [   RadiusW-1:0]      rts_tse_start_radius_i,
    input  logic                                 llr_tse_done_i,
    input  logic           [  ContextW-1:0]      llr_tse_done_ctx_i
);

  // context state
  spt_ctx_phase_e                        phase_q           [NumContexts];
  logic                                  gen_q             [NumContexts];
  logic                                  busy_q            [NumContexts];
  logic                                  killed_q          [NumContexts];
  spt_load_hdr_t                         hdr_q             [NumContexts];
  logic           [  MaxLayers-1:0][1:0] qam_q             [NumContexts];
  logic           [    BudgetW-1:0]      nodes_q           [NumContexts];
  logic                                  exhausted_q       [NumContexts];
  logic                                  constrained_q     [NumContexts];
  logic           [     LevelW-1:0]      con_depth_q       [NumContexts];
  logic           [  PamPoints-1:0]      con_mask_q        [NumContexts];
  logic           [     LevelW-1:0]      depth_q           [NumContexts];
  spt_tse_level_t                        level_q           [NumContexts];
  logic           [    RadiusW-1:0]      radius_q          [NumContexts];
  logic           [  MaxLevels-1:0]      fresh_q           [NumContexts];
  logic           [  PamPoints-1:0]      remaining_q       [NumContexts] [MaxLevels];
  logic           [  SymIndexW-1:0]      first_q           [NumContexts] [MaxLevels];
  logic           [  MaxLevels-1:0]      up_q              [NumContexts];
  logic           [      PathW-1:0]      path_q            [NumContexts];
  logic           [NumContexts-1:0]      free_pending_q;

  logic           [NumContexts-1:0]      kill_now;
  logic           [NumContexts-1:0]      kill_wait;
  logic           [NumContexts-1:0]      copy_end;
  logic           [ NumTenants-1:0]      flush_q;
  logic           [NumContexts-1:0]      flush_hit_q;
  logic           [NumContexts-1:0]      credit_hit_q;
  spt_tse_level_t                        root_level        [NumContexts];
  spt_tse_level_t                        con_root_level    [NumContexts];

  // loader
  logic                                  hdr_valid;
  logic           [   ContextW-1:0]      hdr_ctx;
  spt_load_hdr_t                         hdr_beat;
  logic                                  last_valid;
  logic           [   ContextW-1:0]      last_ctx;
  logic                                  copy_done;
  logic           [   ContextW-1:0]      copy_ctx;

  // issue
  logic           [NumContexts-1:0]      ready;
  logic           [NumContexts-1:0]      ready_credit;
  logic                                  credit_valid;
  logic           [   ContextW-1:0]      credit_ctx;
  logic           [   ContextW-1:0]      any_ctx;
  logic           [   ContextW-1:0]      last_issue_q;
  logic                                  issue_valid;
  logic           [   ContextW-1:0]      issue_ctx;
  spt_tse_op_t                           issue_op;
  logic signed    [  SymValueW-1:0]      issue_sym_re      [   RowSlots];
  logic signed    [  SymValueW-1:0]      issue_sym_im      [   RowSlots];
  logic           [LayerCountW-1:0]      issue_layers;
  logic           [   RowAddrW-1:0]      issue_row_addr;
  logic           [    PdAddrW-1:0]      issue_pd_addr;

  // writeback
  logic                                  wb_valid;
  // the child-order fields of a returning expansion are already in wb_child
  /* verilator lint_off UNUSEDSIGNAL */
  spt_tse_op_t                           wb_op;
  /* verilator lint_on UNUSEDSIGNAL */
  spt_tse_child_t                        wb_child;
  logic           [    MetricW-1:0]      wb_dist;
  logic           [    MetricW-1:0]      wb_metric;
  logic                                  wb_live;
  logic           [   ContextW-1:0]      wb_ctx;
  logic                                  wb_prune;
  logic                                  wb_reject;
  logic                                  wb_descend;
  logic                                  wb_leaf_taken;
  logic                                  wb_stay;
  logic           [  MaxLevels-1:0]      wb_open;
  logic                                  wb_up_found;
  logic           [     LevelW-1:0]      wb_up_depth;
  logic                                  wb_complete;
  logic           [     LevelW-1:0]      wb_next_depth;
  spt_tse_level_t                        wb_down_level;
  spt_tse_level_t                        wb_up_level;
  spt_tse_level_t                        wb_next_level;
  logic                                  wb_out_of_budget;
  logic           [      PathW-1:0]      wb_path;
  logic           [  PathSlots-1:0]      wb_slot;
  logic                                  list_insert;

  // list
  logic                                  list_radius_valid;
  logic           [   ContextW-1:0]      list_radius_ctx;
  logic           [    RadiusW-1:0]      list_radius;

  // node and free reports
  logic                                  node_valid_q;
  spt_tenant_t                           node_tenant_q;
  logic                                  free_valid_q;
  logic           [   ContextW-1:0]      free_ctx_q;
  logic           [NumContexts-1:0]      free_set;
  logic           [NumContexts-1:0]      free_pick;
  logic           [ NumTenants-1:0]      flush_done_q;

  assign hdr_valid         = load_ctx_hdr_valid_i;
  assign hdr_ctx           = load_ctx_hdr_ctx_i;
  assign hdr_beat          = load_ctx_hdr_i;
  assign last_valid        = load_ctx_last_valid_i;
  assign last_ctx          = load_ctx_last_ctx_i;
  assign copy_done         = load_ctx_copy_done_i;
  assign copy_ctx          = load_ctx_copy_ctx_i;
  assign wb_valid          = pd_ctx_valid_i;
  assign wb_op             = pd_ctx_op_i;
  assign wb_child          = pd_ctx_child_i;
  assign wb_dist           = pd_ctx_dist_i;
  assign wb_metric         = pd_ctx_metric_i;
  assign list_radius_valid = list_ctx_radius_valid_i;
  assign list_radius_ctx   = list_ctx_radius_ctx_i;
  assign list_radius       = list_ctx_radius_i;

  // flush and credit of each context's tenant, a cycle ahead
  // The flush is registered here to keep the wire from the csr off the issue path. Load beats of a
  // tenant in reset are cut by the store from the first flush cycle, so the later kill loses nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q      <= '0;
      flush_hit_q  <= '0;
      credit_hit_q <= '0;
    end else begin
      flush_q <= cfg_tenant_flush_i;
      for (int c = 0; c < NumContexts; c++) begin
        spt_tenant_t tenant;
        tenant = hdr_valid && hdr_ctx == ContextW'(c) ? hdr_beat.tenant : hdr_q[c].tenant;
        flush_hit_q[c]  <= cfg_tenant_flush_i[tenant];
        credit_hit_q[c] <= sch_eng_credit_i[tenant];
      end
    end
  end

  // kill on tenant flush
  // A context whose last beat has arrived stays in its copy, marked killed, and is freed when the copy
  // ends, because the loader writes its rows until then.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      copy_end[c] = copy_done && copy_ctx == ContextW'(c);
      kill_now[c] = phase_q[c] != CtxFree && flush_hit_q[c];
      kill_wait[c] = kill_now[c] && (phase_q[c] == CtxCopy && !copy_end[c] ||
          phase_q[c] == CtxLoad && last_valid && last_ctx == ContextW'(c));
    end
  end

  // issue fields of a level, formed when a context's depth or constraint is written
  function automatic spt_tse_level_t level_view(
      logic [LevelW-1:0] depth, logic [LayerCountW-1:0] layers,
      logic [MaxLayers-1:0][1:0] qam_sorted, logic constrained, logic [LevelW-1:0] con_depth,
      logic [PamPoints-1:0] con_mask);
    spt_tse_level_t level;
    level.layer   = LayerW'(layers - 1'b1) - LayerW'(depth >> 1);
    level.qam     = spt_qam_e'(qam_sorted[level.layer]);
    level.leaf    = {1'b0, depth} == {layers, 1'b0} - 1'b1;
    level.allowed = pam_mask(level.qam);
    if (constrained && con_depth == depth) begin
      level.allowed = level.allowed & con_mask;
    end
    return level;
  endfunction

  // root level of each context, unconstrained and for a starting repeated-tree search
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      root_level[c] = level_view('0, hdr_q[c].job.layers, qam_q[c], 1'b0, '0, '0);
      con_root_level[c] = level_view('0, hdr_q[c].job.layers, qam_q[c], 1'b1, rts_tse_start_depth_i,
                                     rts_tse_start_mask_i);
    end
  end

  // round-robin issue over contexts whose last expansion has come back, those whose tenant has
  // credit first
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ready[c]        = phase_q[c] == CtxSearch && !busy_q[c] && !flush_hit_q[c];
      ready_credit[c] = ready[c] && credit_hit_q[c];
    end
  end

  spt_rr_pick #(
      .Count(NumContexts)
  ) u_credit_pick (
      .request_i(ready_credit),
      .last_i   (last_issue_q),
      .valid_o  (credit_valid),
      .index_o  (credit_ctx)
  );

  spt_rr_pick #(
      .Count(NumContexts)
  ) u_any_pick (
      .request_i(ready),
      .last_i   (last_issue_q),
      .valid_o  (issue_valid),
      .index_o  (any_ctx)
  );

  assign issue_ctx = credit_valid ? credit_ctx : any_ctx;

  // Layer, order, leaf flag and allowed points are read from level_q to keep the depth arithmetic
  // off the path from the round robin to the first pipeline stage.
  always_comb begin
    logic [LevelW-1:0] depth;
    spt_tse_level_t level;
    depth                = depth_q[issue_ctx];
    level                = level_q[issue_ctx];
    issue_layers         = hdr_q[issue_ctx].job.layers;

    issue_op.ctx         = issue_ctx;
    issue_op.gen         = gen_q[issue_ctx];
    issue_op.depth       = depth;
    issue_op.layer       = level.layer;
    issue_op.part        = depth[0];
    issue_op.leaf        = level.leaf;
    issue_op.constrained = constrained_q[issue_ctx];
    issue_op.qam         = level.qam;
    issue_op.fresh       = fresh_q[issue_ctx][depth];
    issue_op.allowed     = level.allowed;
    issue_op.remaining   = remaining_q[issue_ctx][depth];
    issue_op.first       = first_q[issue_ctx][depth];
    issue_op.up          = up_q[issue_ctx][depth];

    // symbols of the deeper layers, zero elsewhere
    for (int j = 0; j < RowSlots; j++) begin
      logic [LayerW-1:0] column;
      column = LayerW'(j + 1);
      if (column > level.layer && LayerCountW'(column) < issue_layers) begin
        issue_sym_re[j] = sym_value(spt_qam_e'(qam_q[issue_ctx][column]),
                                    path_q[issue_ctx][(2*(j+1))*SymIndexW+:SymIndexW]);
        issue_sym_im[j] = sym_value(spt_qam_e'(qam_q[issue_ctx][column]),
                                    path_q[issue_ctx][(2*(j+1)+1)*SymIndexW+:SymIndexW]);
      end else begin
        issue_sym_re[j] = '0;
        issue_sym_im[j] = '0;
      end
    end

    issue_row_addr = {issue_ctx, level.layer[LayerW-1:1]};
    issue_pd_addr  = {issue_ctx, depth};
  end

  // context rows, even and odd sorted layers
  spt_ram_1r1w #(
      .Depth(RowDepth),
      .Width(RowW)
  ) u_row_even_ram (
      .clk    (clk),
      .wen_i  (load_row_wen_i),
      .waddr_i(load_row_waddr_i),
      .wdata_i(load_row_even_i),
      .ren_i  (issue_valid),
      .raddr_i(issue_row_addr),
      .rdata_o(ctx_pd_row_even_o)
  );

  spt_ram_1r1w #(
      .Depth(RowDepth),
      .Width(RowW)
  ) u_row_odd_ram (
      .clk    (clk),
      .wen_i  (load_row_wen_i),
      .waddr_i(load_row_waddr_i),
      .wdata_i(load_row_odd_i),
      .ren_i  (issue_valid),
      .raddr_i(issue_row_addr),
      .rdata_o(ctx_pd_row_odd_o)
  );

  // partial distances of the fixed path, one per level
  spt_ram_1r1w #(
      .Depth(NumContexts * MaxLevels),
      .Width(MetricW)
  ) u_pd_ram (
      .clk    (clk),
      .wen_i  (wb_descend),
      .waddr_i({wb_ctx, wb_op.depth + 1'b1}),
      .wdata_i(wb_metric),
      .ren_i  (issue_valid),
      .raddr_i(issue_pd_addr),
      .rdata_o(ctx_pd_dist_o)
  );

  assign ctx_pd_issue_valid_o = issue_valid;
  assign ctx_pd_issue_ctx_o = issue_ctx;
  assign ctx_pd_issue_op_o = issue_op;
  assign ctx_pd_issue_sym_re_o = issue_sym_re;
  assign ctx_pd_issue_sym_im_o = issue_sym_im;

  // outcome of the returning expansion
  // The distance alone decides whether the level's remaining children are dropped. A child that is
  // inside the radius by distance but not with its penalty yields nothing, and its siblings follow.
  assign wb_ctx = wb_op.ctx;
  assign wb_live = wb_valid && wb_op.gen == gen_q[wb_ctx] && phase_q[wb_ctx] == CtxSearch &&
      !kill_now[wb_ctx];
  assign wb_prune = {1'b0, wb_dist} >= radius_q[wb_ctx];
  assign wb_reject = !wb_prune && {1'b0, wb_metric} >= radius_q[wb_ctx];
  assign wb_descend = wb_live && !wb_prune && !wb_reject && !wb_op.leaf;
  assign wb_leaf_taken = wb_live && !wb_prune && !wb_reject && wb_op.leaf;
  assign wb_stay = (wb_leaf_taken || wb_live && wb_reject) && wb_child.remaining != '0;
  assign list_insert = wb_leaf_taken && !wb_op.constrained;

  always_comb begin
    for (int d = 0; d < MaxLevels; d++) begin
      wb_open[d] = LevelW'(d) < wb_op.depth && (fresh_q[wb_ctx][d] || remaining_q[wb_ctx][d] != '0);
    end
    wb_up_found = |wb_open;
    wb_up_depth = '0;
    for (int d = 0; d < MaxLevels; d++) begin
      if (wb_open[d]) wb_up_depth = LevelW'(d);
    end
  end

  // levels one down and at the open level above, formed before the outcome picks one
  assign wb_down_level = level_view(
      wb_op.depth + 1'b1,
      hdr_q[wb_ctx].job.layers,
      qam_q[wb_ctx],
      constrained_q[wb_ctx],
      con_depth_q[wb_ctx],
      con_mask_q[wb_ctx]
  );
  assign wb_up_level = level_view(
      wb_up_depth,
      hdr_q[wb_ctx].job.layers,
      qam_q[wb_ctx],
      constrained_q[wb_ctx],
      con_depth_q[wb_ctx],
      con_mask_q[wb_ctx]
  );

  always_comb begin
    wb_complete   = 1'b0;
    wb_next_depth = wb_op.depth;
    wb_next_level = level_q[wb_ctx];
    if (wb_descend) begin
      wb_next_depth = wb_op.depth + 1'b1;
      wb_next_level = wb_down_level;
    end else if (!wb_stay) begin
      wb_complete   = !wb_up_found;
      wb_next_depth = wb_up_depth;
      wb_next_level = wb_up_level;
    end
  end

  assign wb_out_of_budget = nodes_q[wb_ctx] == hdr_q[wb_ctx].job.budget;

  always_comb begin
    wb_slot = '0;
    wb_slot[{wb_op.layer, wb_op.part}] = 1'b1;
    for (int s = 0; s < PathSlots; s++) begin
      wb_path[s*SymIndexW+:SymIndexW] = wb_slot[s] ? wb_child.index :
          path_q[wb_ctx][s*SymIndexW+:SymIndexW];
    end
  end


  assign ctx_list_insert_valid_o = list_insert;
  assign ctx_list_insert_path_o  = wb_path;

  // context state updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumContexts; c++) begin
        phase_q[c]       <= CtxFree;
        gen_q[c]         <= 1'b0;
        busy_q[c]        <= 1'b0;
        killed_q[c]      <= 1'b0;
        hdr_q[c]         <= '0;
        qam_q[c]         <= '0;
        nodes_q[c]       <= '0;
        exhausted_q[c]   <= 1'b0;
        constrained_q[c] <= 1'b0;
        con_depth_q[c]   <= '0;
        con_mask_q[c]    <= '0;
        depth_q[c]       <= '0;
        level_q[c]       <= '0;
        radius_q[c]      <= RadiusInfinite;
        fresh_q[c]       <= '0;
        up_q[c]          <= '0;
        path_q[c]        <= '0;
        for (int d = 0; d < MaxLevels; d++) begin
          remaining_q[c][d] <= '0;
          first_q[c][d]     <= '0;
        end
      end
      free_pending_q <= '0;
      last_issue_q   <= ContextW'(NumContexts - 1);
    end else begin
      free_pending_q <= (free_pending_q & ~free_pick) | free_set;

      if (issue_valid) begin
        last_issue_q <= issue_ctx;
      end

      for (int c = 0; c < NumContexts; c++) begin

        // load
        if (hdr_valid && hdr_ctx == ContextW'(c)) begin
          phase_q[c]  <= CtxLoad;
          killed_q[c] <= 1'b0;
          hdr_q[c]    <= hdr_beat;
          for (int k = 0; k < MaxLayers; k++) begin
            qam_q[c][k] <= hdr_beat.job.qam[hdr_beat.job.perm[k]];
          end
        end
        if (last_valid && last_ctx == ContextW'(c)) begin
          phase_q[c] <= CtxCopy;
        end

        // list phase start
        if (copy_end[c]) begin
          if (killed_q[c] || kill_now[c]) begin
            phase_q[c] <= CtxFree;
          end else begin
            phase_q[c]       <= hdr_q[c].job.budget == '0 ? CtxInit : CtxSearch;
            exhausted_q[c]   <= hdr_q[c].job.budget == '0;
            nodes_q[c]       <= '0;
            constrained_q[c] <= 1'b0;
            depth_q[c]       <= '0;
            level_q[c]       <= root_level[c];
            radius_q[c]      <= RadiusInfinite;
            fresh_q[c]       <= MaxLevels'(1);
            path_q[c]        <= '0;
          end
        end

        // expansion issued
        if (issue_valid && issue_ctx == ContextW'(c)) begin
          busy_q[c]  <= 1'b1;
          nodes_q[c] <= nodes_q[c] + 1'b1;
        end

        // expansion returned
        if (wb_valid && wb_ctx == ContextW'(c) && wb_op.gen == gen_q[c]) begin
          busy_q[c] <= 1'b0;
        end
        if (wb_live && wb_ctx == ContextW'(c)) begin
          fresh_q[c][wb_op.depth]     <= 1'b0;
          first_q[c][wb_op.depth]     <= wb_child.first;
          up_q[c][wb_op.depth]        <= wb_child.up;
          remaining_q[c][wb_op.depth] <= wb_prune ? '0 : wb_child.remaining;
          if (wb_descend) begin
            path_q[c]                    <= wb_path;
            fresh_q[c][wb_op.depth+1'b1] <= 1'b1;
          end
          if (wb_leaf_taken && wb_op.constrained) begin
            radius_q[c] <= {1'b0, wb_metric};
          end
          depth_q[c] <= wb_next_depth;
          level_q[c] <= wb_next_level;
          if (wb_complete) begin
            phase_q[c] <= wb_op.constrained ? CtxStart : CtxInit;
          end else if (wb_out_of_budget) begin
            phase_q[c]     <= wb_op.constrained ? CtxOut : CtxInit;
            exhausted_q[c] <= 1'b1;
          end
        end

        // list radius
        if (list_radius_valid && list_radius_ctx == ContextW'(c) && phase_q[c] == CtxSearch &&
            !constrained_q[c]) begin
          radius_q[c] <= list_radius;
        end

        // repeated-tree search
        if (rts_tse_init_done_i && rts_tse_init_ctx_i == ContextW'(c) && phase_q[c] == CtxInit) begin
          phase_q[c] <= CtxStart;
        end
        if (rts_tse_start_done_i && rts_tse_start_ctx_i == ContextW'(c) &&
            phase_q[c] == CtxStart) begin
          if (!rts_tse_start_search_i) begin
            phase_q[c] <= CtxOut;
          end else if (nodes_q[c] == hdr_q[c].job.budget) begin
            phase_q[c]     <= CtxOut;
            exhausted_q[c] <= 1'b1;
          end else begin
            phase_q[c]       <= CtxSearch;
            constrained_q[c] <= 1'b1;
            con_depth_q[c]   <= rts_tse_start_depth_i;
            con_mask_q[c]    <= rts_tse_start_mask_i;
            radius_q[c]      <= rts_tse_start_radius_i;
            depth_q[c]       <= '0;
            level_q[c]       <= con_root_level[c];
            fresh_q[c]       <= MaxLevels'(1);
          end
        end

        // results sent
        if (llr_tse_done_i && llr_tse_done_ctx_i == ContextW'(c) && phase_q[c] == CtxOut) begin
          phase_q[c] <= CtxFree;
        end

        // tenant flush wins over every other event
        // A context still loading is freed at once because the store has cut its remaining beats.
        if (kill_now[c]) begin
          if (kill_wait[c]) begin
            killed_q[c] <= 1'b1;
          end else begin
            phase_q[c] <= CtxFree;
            gen_q[c]   <= !gen_q[c];
            busy_q[c]  <= 1'b0;
          end
        end
      end
    end
  end

  // free reports, one a cycle
  always_comb begin
    free_set = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (copy_end[c] && killed_q[c]) free_set[c] = 1'b1;
      if (llr_tse_done_i && llr_tse_done_ctx_i == ContextW'(c) && phase_q[c] == CtxOut) begin
        free_set[c] = 1'b1;
      end
      if (kill_now[c] && !kill_wait[c]) free_set[c] = 1'b1;
    end
    free_pick = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (free_pending_q[c]) free_pick = NumContexts'(1) << c;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= 1'b0;
      free_ctx_q    <= '0;
      node_valid_q  <= 1'b0;
      node_tenant_q <= '0;
      flush_done_q  <= '0;
    end else begin
      free_valid_q <= |free_pick;
      for (int c = 0; c < NumContexts; c++) begin
        if (free_pick[c]) free_ctx_q <= ContextW'(c);
      end
      node_valid_q  <= issue_valid;
      node_tenant_q <= hdr_q[issue_ctx].tenant;
      for (int t = 0; t < NumTenants; t++) begin
        logic held;
        held = 1'b0;
        for (int c = 0; c < NumContexts; c++) begin
          if ((phase_q[c] != CtxFree || free_pending_q[c]) && hdr_q[c].tenant == TenantW'(t)) begin
            held = 1'b1;
          end
        end
        flush_done_q[t] <= flush_q[t] && !held;
      end
    end
  end

  assign eng_sch_node_valid_o     = node_valid_q;
  assign eng_sch_node_tenant_o    = node_tenant_q;
  assign eng_sch_ctx_free_valid_o = free_valid_q;
  assign eng_sch_ctx_free_ctx_o   = free_ctx_q;
  assign eng_csr_flush_done_o     = flush_done_q;

  // leaf of a constrained search, to the counter-hypothesis update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tse_rts_leaf_valid_o <= 1'b0;
    end else begin
      tse_rts_leaf_valid_o <= wb_leaf_taken && wb_op.constrained;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_leaf_taken && wb_op.constrained) begin
      tse_rts_leaf_ctx_o    <= wb_ctx;
      tse_rts_leaf_metric_o <= wb_metric;
      tse_rts_leaf_path_o   <= wb_path;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      tse_phase_o[c]     = phase_q[c];
      tse_kill_o[c]      = kill_now[c];
      tse_hdr_o[c]       = hdr_q[c];
      tse_qam_o[c]       = qam_q[c];
      tse_exhausted_o[c] = exhausted_q[c];
    end
  end

endmodule

module spt_tse_level
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load_lvl_row_wen_i,
    input  logic           [   RowAddrW-1:0] load_lvl_row_waddr_i,
    input  spt_tse_row_t                     load_lvl_row_even_i,
    input  spt_tse_row_t                     load_lvl_row_odd_i,
    input  logic                             ctx_lvl_rd_en_i,
    input  logic           [   RowAddrW-1:0] ctx_lvl_row_raddr_i,
    input  logic           [    PdAddrW-1:0] ctx_lvl_rd_addr_i,
    output spt_tse_row_t                     lvl_pd_row_even_o,
    output spt_tse_row_t                     lvl_pd_row_odd_o,
    output logic           [    MetricW-1:0] lvl_pd_dist_o,
    output logic                             lvl_ctx_fresh_o,
    output logic           [  PamPoints-1:0] lvl_ctx_remaining_o,
    output logic           [  SymIndexW-1:0] lvl_ctx_first_o,
    output logic                             lvl_ctx_up_o,
    input  logic           [NumContexts-1:0] ctx_lvl_list_start_i,
    input  logic           [NumContexts-1:0] ctx_lvl_search_start_i,
    // only the context and depth of the returning expansion and its child's order fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_tse_op_t                      pd_lvl_op_i,
    input  spt_tse_child_t                   pd_lvl_child_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [    MetricW-1:0] pd_lvl_metric_i,
    input  logic                             ctx_lvl_live_i,
    input  logic                             ctx_lvl_prune_i,
    input  logic                             ctx_lvl_descend_i,
    output logic           [  MaxLevels-1:0] lvl_ctx_open_o
);

  // order state of every level
  logic           [MaxLevels-1:0] fresh_q    [NumContexts];
  logic           [PamPoints-1:0] remaining_q[NumContexts] [MaxLevels];
  logic           [SymIndexW-1:0] first_q    [NumContexts] [MaxLevels];
  logic           [MaxLevels-1:0] up_q       [NumContexts];

  logic           [ ContextW-1:0] rd_ctx;
  logic           [   LevelW-1:0] rd_depth;

  // writeback
  logic                           wb_live;
  /* verilator lint_off UNUSEDSIGNAL */
  spt_tse_op_t                    wb_op;
  spt_tse_child_t                 wb_child;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [ ContextW-1:0] wb_ctx;
  logic                           wb_prune;
  logic                           wb_descend;

  assign wb_live    = ctx_lvl_live_i;
  assign wb_op      = pd_lvl_op_i;
  assign wb_child   = pd_lvl_child_i;
  assign wb_ctx     = wb_op.ctx;
  assign wb_prune   = ctx_lvl_prune_i;
  assign wb_descend = ctx_lvl_descend_i;

  // context rows, even and odd sorted layers
  spt_ram_1r1w #(
      .Depth(RowDepth),
      .Width(RowW)
  ) u_row_even_ram (
      .clk    (clk),
      .wen_i  (load_lvl_row_wen_i),
      .waddr_i(load_lvl_row_waddr_i),
      .wdata_i(load_lvl_row_even_i),
      .ren_i  (ctx_lvl_rd_en_i),
      .raddr_i(ctx_lvl_row_raddr_i),
      .rdata_o(lvl_pd_row_even_o)
  );

  spt_ram_1r1w #(
      .Depth(RowDepth),
      .Width(RowW)
  ) u_row_odd_ram (
      .clk    (clk),
      .wen_i  (load_lvl_row_wen_i),
      .waddr_i(load_lvl_row_waddr_i),
      .wdata_i(load_lvl_row_odd_i),
      .ren_i  (ctx_lvl_rd_en_i),
      .raddr_i(ctx_lvl_row_raddr_i),
      .rdata_o(lvl_pd_row_odd_o)
  );

  // partial distances of the fixed path, one per level
  spt_ram_1r1w #(
      .Depth(NumContexts * MaxLevels),
      .Width(MetricW)
  ) u_pd_ram (
      .clk    (clk),
      .wen_i  (wb_descend),
      .waddr_i({wb_ctx, wb_op.depth + 1'b1}),
      .wdata_i(pd_lvl_metric_i),
      .ren_i  (ctx_lvl_rd_en_i),
      .raddr_i(ctx_lvl_rd_addr_i),
      .rdata_o(lvl_pd_dist_o)
  );

  // order state of the issued level
  assign {rd_ctx, rd_depth}  = ctx_lvl_rd_addr_i;
  assign lvl_ctx_fresh_o     = fresh_q[rd_ctx][rd_depth];
  assign lvl_ctx_remaining_o = remaining_q[rd_ctx][rd_depth];
  assign lvl_ctx_first_o     = first_q[rd_ctx][rd_depth];
  assign lvl_ctx_up_o        = up_q[rd_ctx][rd_depth];

  // levels of the returning context with children left
  always_comb begin
    for (int d = 0; d < MaxLevels; d++) begin
      lvl_ctx_open_o[d] = fresh_q[wb_ctx][d] || remaining_q[wb_ctx][d] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumContexts; c++) begin
        fresh_q[c] <= '0;
        up_q[c]    <= '0;
        for (int d = 0; d < MaxLevels; d++) begin
          remaining_q[c][d] <= '0;
          first_q[c][d]     <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NumContexts; c++) begin

        // list phase start
        if (ctx_lvl_list_start_i[c]) begin
          fresh_q[c] <= MaxLevels'(1);
        end

        // expansion returned
        if (wb_live && wb_ctx == ContextW'(c)) begin
          fresh_q[c][wb_op.depth]     <= 1'b0;
          first_q[c][wb_op.depth]     <= wb_child.first;
          up_q[c][wb_op.depth]        <= wb_child.up;
          remaining_q[c][wb_op.depth] <= wb_prune ? '0 : wb_child.remaining;
          if (wb_descend) begin
            fresh_q[c][wb_op.depth+1'b1] <= 1'b1;
          end
        end

        // constrained search start
        if (ctx_lvl_search_start_i[c]) begin
          fresh_q[c] <= MaxLevels'(1);
        end
      end
    end
  end

endmodule

module spt_tse_list
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear_valid_i,
    input  logic [  ContextW-1:0] clear_ctx_i,
    input  logic                  insert_valid_i,
    input  logic [  ContextW-1:0] insert_ctx_i,
    input  logic [   MetricW-1:0] insert_metric_i,
    input  logic [     PathW-1:0] insert_path_i,
    input  logic [ListCountW-1:0] list_size_i    [NumContexts],
    input  logic [   MetricW-1:0] list_radius_i  [NumContexts],
    output logic                  radius_valid_o,
    output logic [  ContextW-1:0] radius_ctx_o,
    output logic [   RadiusW-1:0] radius_o,
    output logic [ListCountW-1:0] count_o        [NumContexts],
    output logic [ListIndexW-1:0] ml_index_o     [NumContexts],
    output logic [   MetricW-1:0] best_o         [NumContexts],
    input  logic                  rd_en_i,
    input  logic [  ContextW-1:0] rd_ctx_i,
    input  logic [ListIndexW-1:0] rd_index_i,
    output logic [     PathW-1:0] rd_path_o,
    output logic [   MetricW-1:0] rd_metric_o
);

  localparam int unsigned Quarters = 4;

  logic [MaxList-1:0][MetricW-1:0] metrics[NumContexts];
  logic [ListCountW-1:0] count_q[NumContexts];
  logic [MetricW-1:0] best_q[NumContexts];
  logic [ListIndexW-1:0] ml_q[NumContexts];
  logic [ListIndexW-1:0] worst_index_q[NumContexts];

  logic insert_full;
  logic [ListIndexW-1:0] insert_index;
  logic [ListCountW-1:0] insert_size;

  // worst search, three stages
  logic valid_r0;
  logic [ContextW-1:0] ctx_r0;
  logic [MetricW-1:0] live_metric[MaxList];
  logic valid_r1;
  logic [ContextW-1:0] ctx_r1;
  logic [MetricW-1:0] live_metric_r1[MaxList];
  logic [MetricW-1:0] best_r1;
  logic [MetricW-1:0] list_radius_r1;
  logic full_r1;
  logic [MetricW-1:0] quarter_metric[Quarters];
  logic [ListIndexW-1:0] quarter_index[Quarters];
  logic valid_r2;
  logic [ContextW-1:0] ctx_r2;
  logic [MetricW-1:0] quarter_metric_r2[Quarters];
  logic [ListIndexW-1:0] quarter_index_r2[Quarters];
  logic [MetricW:0] reach_r2;
  logic full_r2;
  logic [MetricW-1:0] worst_metric;
  logic [ListIndexW-1:0] worst_index;
  logic [MetricW-1:0] reach_sat;

  // insertion
  assign insert_size = list_size_i[insert_ctx_i];
  assign insert_full = count_q[insert_ctx_i] >= insert_size;
  assign insert_index = insert_full ? worst_index_q[insert_ctx_i] : ListIndexW'(count_q[insert_ctx_i]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumContexts; c++) begin
        count_q[c]       <= '0;
        best_q[c]        <= MetricMax;
        ml_q[c]          <= '0;
        worst_index_q[c] <= '0;
      end
    end else begin
      if (clear_valid_i) begin
        count_q[clear_ctx_i]       <= '0;
        best_q[clear_ctx_i]        <= MetricMax;
        ml_q[clear_ctx_i]          <= '0;
        worst_index_q[clear_ctx_i] <= '0;
      end
      if (insert_valid_i) begin
        if (!insert_full) begin
          count_q[insert_ctx_i] <= count_q[insert_ctx_i] + 1'b1;
        end
        if (insert_metric_i < best_q[insert_ctx_i] ||
            (insert_metric_i == best_q[insert_ctx_i] && insert_index < ml_q[insert_ctx_i])) begin
          best_q[insert_ctx_i] <= insert_metric_i;
          ml_q[insert_ctx_i]   <= insert_index;
        end
      end
      if (valid_r2) begin
        worst_index_q[ctx_r2] <= worst_index;
      end
    end
  end

  // leaf metrics in flops, one register file per context, for the replace-worst search
  for (genvar c = 0; c < NumContexts; c++) begin : gen_metrics
    logic [MetricW-1:0] metric_q[MaxList];

    always_ff @(posedge clk) begin
      if (insert_valid_i && insert_ctx_i == ContextW'(c)) begin
        metric_q[insert_index] <= insert_metric_i;
      end
    end

    for (genvar i = 0; i < MaxList; i++) begin : gen_entry
      assign metrics[c][i] = metric_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r0 <= 1'b0;
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
    end else begin
      valid_r0 <= insert_valid_i;
      valid_r1 <= valid_r0;
      valid_r2 <= valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid_i) begin
      ctx_r0 <= insert_ctx_i;
    end
  end

  // context select, empty entries read as zero
  always_comb begin
    for (int i = 0; i < MaxList; i++) begin
      live_metric[i] = ListCountW'(i) < count_q[ctx_r0] ? metrics[ctx_r0][i] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r0) begin
      ctx_r1         <= ctx_r0;
      live_metric_r1 <= live_metric;
      best_r1        <= best_q[ctx_r0];
      list_radius_r1 <= list_radius_i[ctx_r0];
      full_r1        <= count_q[ctx_r0] >= list_size_i[ctx_r0];
    end
  end

  // largest metric per quarter in a pair tree, lowest index on a tie
  always_comb begin
    for (int q = 0; q < Quarters; q++) begin
      logic [MetricW-1:0] pair_metric[2];
      logic [ListIndexW-1:0] pair_index[2];
      for (int p = 0; p < 2; p++) begin
        int low;
        low = 4 * q + 2 * p;
        if (live_metric_r1[low+1] > live_metric_r1[low]) begin
          pair_metric[p] = live_metric_r1[low+1];
          pair_index[p]  = ListIndexW'(low + 1);
        end else begin
          pair_metric[p] = live_metric_r1[low];
          pair_index[p]  = ListIndexW'(low);
        end
      end
      if (pair_metric[1] > pair_metric[0]) begin
        quarter_metric[q] = pair_metric[1];
        quarter_index[q]  = pair_index[1];
      end else begin
        quarter_metric[q] = pair_metric[0];
        quarter_index[q]  = pair_index[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r1) begin
      ctx_r2            <= ctx_r1;
      quarter_metric_r2 <= quarter_metric;
      quarter_index_r2  <= quarter_index;
      reach_r2          <= {1'b0, best_r1} + {1'b0, list_radius_r1};
      full_r2           <= full_r1;
    end
  end

  // largest of the quarters, same tie rule
  always_comb begin
    logic [MetricW-1:0] half_metric[2];
    logic [ListIndexW-1:0] half_index[2];
    for (int h = 0; h < 2; h++) begin
      if (quarter_metric_r2[2*h+1] > quarter_metric_r2[2*h]) begin
        half_metric[h] = quarter_metric_r2[2*h+1];
        half_index[h]  = quarter_index_r2[2*h+1];
      end else begin
        half_metric[h] = quarter_metric_r2[2*h];
        half_index[h]  = quarter_index_r2[2*h];
      end
    end
    if (half_metric[1] > half_metric[0]) begin
      worst_metric = half_metric[1];
      worst_index  = half_index[1];
    end else begin
      worst_metric = half_metric[0];
      worst_index  = half_index[0];
    end
  end

  // radius after the insertion
  assign reach_sat = usat_metric(reach_r2);

  always_comb begin
    radius_valid_o = valid_r2;
    radius_ctx_o   = ctx_r2;
    radius_o       = {1'b0, reach_sat};
    if (full_r2 && worst_metric < reach_sat) begin
      radius_o = {1'b0, worst_metric};
    end
  end

  // leaf paths
  spt_ram_1r1w #(
      .Depth(NumContexts * MaxList),
      .Width(PathW)
  ) u_path_ram (
      .clk    (clk),
      .wen_i  (insert_valid_i),
      .waddr_i({insert_ctx_i, insert_index}),
      .wdata_i(insert_path_i),
      .ren_i  (rd_en_i),
      .raddr_i({rd_ctx_i, rd_index_i}),
      .rdata_o(rd_path_o)
  );

  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_metric_o <= metrics[rd_ctx_i][rd_index_i];
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      count_o[c]    = count_q[c];
      ml_index_o[c] = ml_q[c];
      best_o[c]     = best_q[c];
    end
  end

endmodule

module spt_rts_row
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       const_en_i,
    input  logic            [    LayerCountW-1:0]      layers_i,
    input  logic            [      MaxLayers-1:0][1:0] qam_i,
    input  logic            [        MetricW-1:0]      lambda_ml_i,
    input  logic            [        MetricW-1:0]      thr_radius_i,
    input  logic            [        SparseW-1:0]      sparse_i,
    input  logic            [   BitPositions-1:0]      ml_labels_i,
    input  logic                                       clear_i,
    input  logic                                       scan_i,
    input  logic            [          PathW-1:0]      tse_rts_list_rd_path_i,
    input  logic            [        MetricW-1:0]      tse_rts_list_rd_metric_i,
    output spt_lambda_row_t                            acc_o,
    output logic            [   BitPositions-1:0]      class1_o,
    output logic            [   BitPositions-1:0]      class2_o,
    output logic                                       class1_full_o,
    input  logic            [         LayerW-1:0]      apri_row_i,
    output spt_lambda_t     [MaxBitsPerLayer-1:0]      apri_lambda_o,
    output logic            [MaxBitsPerLayer-1:0]      apri_valid_o
);

  spt_lambda_row_t                       acc_q;
  logic            [   BitPositions-1:0] valid_positions_q;
  logic            [        RadiusW-1:0] class2_limit_q;
  logic            [   BitPositions-1:0] scan_differ;
  spt_lambda_row_t                       scan_row;
  logic            [   BitPositions-1:0] acc_class1;
  logic            [   BitPositions-1:0] acc_class2;
  spt_lambda_t     [MaxBitsPerLayer-1:0] apri_lambda_q;
  logic            [MaxBitsPerLayer-1:0] apri_valid_q;

  // context constants, a cycle behind the context
  // They are first used two cycles after the pick, and neither the header nor the list of a context
  // in its init or start phase changes, so the lag is never seen. The class-2 test compares with
  // lambda_ML + thr_radius, which equals the test on the difference because the sum cannot overflow.
  always_ff @(posedge clk) begin
    if (const_en_i) begin
      valid_positions_q <= position_valid(layers_i, qam_i);
      class2_limit_q    <= {1'b0, lambda_ml_i} + {1'b0, thr_radius_i};
    end
  end

  // list entries fold into the counter-hypotheses
  assign scan_differ = (path_labels(
      tse_rts_list_rd_path_i, qam_i
  ) ^ ml_labels_i) & valid_positions_q;

  always_comb begin
    scan_row = acc_q;
    for (int i = 0; i < BitPositions; i++) begin
      if (scan_differ[i] && (acc_q[i].missing || tse_rts_list_rd_metric_i < acc_q[i].metric)) begin
        scan_row[i] = '{missing: 1'b0, metric: tse_rts_list_rd_metric_i};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear_i) begin
      for (int i = 0; i < BitPositions; i++) begin
        acc_q[i] <= '{missing: 1'b1, metric: '0};
      end
    end else if (scan_i) begin
      acc_q <= scan_row;
    end
  end

  assign acc_o = acc_q;

  // candidate classes
  always_comb begin
    for (int i = 0; i < BitPositions; i++) begin
      acc_class1[i] = valid_positions_q[i] && acc_q[i].missing;
      acc_class2[i] = valid_positions_q[i] && !acc_q[i].missing &&
          {1'b0, acc_q[i].metric} < class2_limit_q;
    end
  end

  always_comb begin
    logic [BitCountW-1:0] count;
    count = '0;
    for (int i = 0; i < BitPositions; i++) begin
      count = count + BitCountW'(acc_class1[i]);
    end
    class1_full_o = count >= BitCountW'(sparse_i);
  end

  assign class1_o = acc_class1;
  assign class2_o = acc_class2;

  // one sorted layer of the row for the flagged class-2 test
  // The layer is registered in the cycle of its products, so the wide row select ends at flops and
  // not in the class compare. The row and the valid positions do not change from the first class
  // cycle to the last stage cycle, so the copy holds the values the compare read before.
  always_ff @(posedge clk) begin
    for (int i = 0; i < MaxBitsPerLayer; i++) begin
      apri_lambda_q[i] <= acc_q[apri_row_i*MaxBitsPerLayer+i];
      apri_valid_q[i]  <= valid_positions_q[apri_row_i*MaxBitsPerLayer+i];
    end
  end

  assign apri_lambda_o = apri_lambda_q;
  assign apri_valid_o  = apri_valid_q;

endmodule

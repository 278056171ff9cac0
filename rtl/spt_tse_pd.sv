module spt_tse_pd
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            issue_valid_i,
    input  spt_tse_op_t                     issue_op_i,
    input  logic signed     [SymValueW-1:0] issue_sym_re_i[   RowSlots],
    input  logic signed     [SymValueW-1:0] issue_sym_im_i[   RowSlots],
    input  spt_tse_row_t                    row_even_i,
    input  spt_tse_row_t                    row_odd_i,
    input  logic            [  MetricW-1:0] pd_i,
    input  spt_apri_level_t                 apri_i,
    input  logic            [    NvarW-1:0] ctx_nvar_i    [NumContexts],
    output logic                            out_valid_o,
    output spt_tse_op_t                     out_op_o,
    output spt_tse_child_t                  out_child_o,
    output logic            [  MetricW-1:0] out_dist_o,
    output logic            [  MetricW-1:0] out_metric_o
);

  logic valid_s2;
  spt_tse_op_t op_s2;
  logic signed [ResidualW-1:0] residual_s2;
  spt_layer_const_t lc_s2;
  logic [MetricW-1:0] pd_s2;
  logic [ApriProductW-1:0] product_s2[LabelsPerDim];
  logic [LabelsPerDim-1:0] hard_s2;

  // The pipeline is laid out as two parts cut after the stage-2 logic, so the residual and the
  // a-priori products leave the first part unregistered and are captured by the stage-3 flops.
  spt_tse_pd_residual u_residual (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue_valid_i (issue_valid_i),
      .issue_op_i    (issue_op_i),
      .issue_sym_re_i(issue_sym_re_i),
      .issue_sym_im_i(issue_sym_im_i),
      .row_even_i    (row_even_i),
      .row_odd_i     (row_odd_i),
      .pd_i          (pd_i),
      .apri_i        (apri_i),
      .ctx_nvar_i    (ctx_nvar_i),
      .valid_o       (valid_s2),
      .op_o          (op_s2),
      .residual_o    (residual_s2),
      .lc_o          (lc_s2),
      .pd_o          (pd_s2),
      .product_o     (product_s2),
      .hard_o        (hard_s2)
  );

  spt_tse_pd_child u_child (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (valid_s2),
      .op_i        (op_s2),
      .residual_i  (residual_s2),
      .lc_i        (lc_s2),
      .pd_i        (pd_s2),
      .product_i   (product_s2),
      .hard_i      (hard_s2),
      .out_valid_o (out_valid_o),
      .out_op_o    (out_op_o),
      .out_child_o (out_child_o),
      .out_dist_o  (out_dist_o),
      .out_metric_o(out_metric_o)
  );

endmodule

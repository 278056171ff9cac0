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

  logic valid_s3;
  spt_tse_op_t op_s3;
  logic signed [CenterW-1:0] center_s3;
  logic signed [SquareW-1:0] square_s3;
  logic signed [CrossW-1:0] cross_s3;
  logic [EnergyTermW-1:0] energy_term_s3[PamPoints/2];
  logic [MetricW-1:0] pd_s3;
  logic [PairLowW-1:0] pair_low_s3[LabelPairs];
  logic [PairHighW-1:0] pair_high_s3[LabelPairs];

  // The pipeline is laid out as two parts cut after the stage-3 logic, so the terms leave the
  // first part unregistered and are captured by the stage-4 flops of the second.
  spt_tse_pd_terms u_terms (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid_i(issue_valid_i),
      .issue_op_i(issue_op_i),
      .issue_sym_re_i(issue_sym_re_i),
      .issue_sym_im_i(issue_sym_im_i),
      .row_even_i(row_even_i),
      .row_odd_i(row_odd_i),
      .pd_i(pd_i),
      .apri_i(apri_i),
      .ctx_nvar_i(ctx_nvar_i),
      .valid_o(valid_s3),
      .op_o(op_s3),
      .center_o(center_s3),
      .square_o(square_s3),
      .cross_o(cross_s3),
      .energy_term_o(energy_term_s3),
      .pd_o(pd_s3),
      .pair_low_o(pair_low_s3),
      .pair_high_o(pair_high_s3)
  );

  spt_tse_pd_child u_child (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(valid_s3),
      .op_i(op_s3),
      .center_i(center_s3),
      .square_i(square_s3),
      .cross_i(cross_s3),
      .energy_term_i(energy_term_s3),
      .pd_i(pd_s3),
      .pair_low_i(pair_low_s3),
      .pair_high_i(pair_high_s3),
      .out_valid_o(out_valid_o),
      .out_op_o(out_op_o),
      .out_child_o(out_child_o),
      .out_dist_o(out_dist_o),
      .out_metric_o(out_metric_o)
  );

endmodule

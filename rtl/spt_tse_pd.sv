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

  logic valid_s4;
  spt_tse_op_t op_s4;
  logic signed [CenterW-1:0] center_s4;
  logic signed [SquareW-1:0] square_s4;
  logic signed [CrossW-1:0] cross_s4;
  logic [EnergyTermW-1:0] energy_term_s4[PamPoints/2];
  logic [MetricW-1:0] pd_s4;
  logic [PairLowW-1:0] pair_low_s4[LabelPairs];
  logic [PairHighW-1:0] pair_high_s4[LabelPairs];

  // The pipeline is laid out as two parts cut after the stage-4 flops. The logic of stages 2 and 3
  // takes nearly the whole period, so only stage 4 has room for the port delay of a part.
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
      .valid_o(valid_s4),
      .op_o(op_s4),
      .center_o(center_s4),
      .square_o(square_s4),
      .cross_o(cross_s4),
      .energy_term_o(energy_term_s4),
      .pd_o(pd_s4),
      .pair_low_o(pair_low_s4),
      .pair_high_o(pair_high_s4)
  );

  spt_tse_pd_child u_child (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(valid_s4),
      .op_i(op_s4),
      .center_i(center_s4),
      .square_i(square_s4),
      .cross_i(cross_s4),
      .energy_term_i(energy_term_s4),
      .pd_i(pd_s4),
      .pair_low_i(pair_low_s4),
      .pair_high_i(pair_high_s4),
      .out_valid_o(out_valid_o),
      .out_op_o(out_op_o),
      .out_child_o(out_child_o),
      .out_dist_o(out_dist_o),
      .out_metric_o(out_metric_o)
  );

endmodule

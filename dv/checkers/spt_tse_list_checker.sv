module spt_tse_list_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [ListCountW-1:0]              count_q       [NumContexts],
    input logic [ListCountW-1:0]              list_size_i   [NumContexts],
    input logic [   MetricW-1:0]              best_q        [NumContexts],
    input logic [ListIndexW-1:0]              ml_q          [NumContexts],
    input logic [   MaxList-1:0][MetricW-1:0] metrics       [NumContexts],
    input logic                               insert_valid_i,
    input logic [  ContextW-1:0]              insert_ctx_i,
    input logic                               clear_valid_i,
    input logic [  ContextW-1:0]              clear_ctx_i,
    input logic                               valid_r0,
    input logic [  ContextW-1:0]              ctx_r0,
    input logic                               valid_r1,
    input logic [  ContextW-1:0]              ctx_r1,
    input logic                               valid_r2,
    input logic [  ContextW-1:0]              ctx_r2
);

  assert property (@(posedge clk) disable iff (!rst_n) !(insert_valid_i && clear_valid_i &&
                                                         insert_ctx_i == clear_ctx_i));

  // the replace-worst index of a context is settled before its next insertion
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid_i |->
      !(valid_r0 && ctx_r0 == insert_ctx_i) && !(valid_r1 && ctx_r1 == insert_ctx_i) &&
      !(valid_r2 && ctx_r2 == insert_ctx_i));

  for (genvar c = 0; c < NumContexts; c++) begin : gen_context
    // the list never outgrows its size, and the ml entry holds the best metric
    assert property (@(posedge clk) disable iff (!rst_n)
        insert_valid_i && insert_ctx_i == ContextW'(c) |-> count_q[c] <= list_size_i[c]);

    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[c] != '0 |-> ListCountW'(ml_q[c]) < count_q[c] && metrics[c][ml_q[c]] == best_q[c]);
  end

endmodule

bind spt_tse_list spt_tse_list_checker u_spt_tse_list_checker (.*);

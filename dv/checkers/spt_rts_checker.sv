module spt_rts_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input spt_load_hdr_t                tse_hdr_i             [NumContexts],
    input logic          [ MetricW-1:0] tse_best_i            [NumContexts],
    input logic          [ SparseW-1:0] selected_q            [NumContexts],
    input logic                         ram_ren,
    input logic                         ram_wen,
    input logic          [ContextW-1:0] ram_raddr,
    input logic          [ContextW-1:0] ram_waddr,
    input logic                         leaf_valid_b,
    input logic                         rts_tse_start_done_o,
    input logic          [ContextW-1:0] rts_tse_start_ctx_o,
    input logic                         rts_tse_start_search_o,
    input logic          [ RadiusW-1:0] rts_tse_start_radius_o,
    input logic                         rts_tse_init_done_o,
    input logic                         llr_rts_row_req_i,
    input logic                         rts_llr_row_gnt_o
);

  // no read of a row in the cycle it is written
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren && ram_wen |-> ram_raddr != ram_waddr);

  // a constrained search starts inside the ml metric plus the clip radius
  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_start_done_o && rts_tse_start_search_o |->
      rts_tse_start_radius_o <= {1'b0, tse_best_i[rts_tse_start_ctx_o]} +
      {1'b0, tse_hdr_i[rts_tse_start_ctx_o].job.clip_radius});

  assert property (@(posedge clk) disable iff (!rst_n) !(rts_tse_start_done_o && rts_tse_init_done_o));

  // at most K constrained searches an element
  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_start_done_o && rts_tse_start_search_o |->
      selected_q[rts_tse_start_ctx_o] <= tse_hdr_i[rts_tse_start_ctx_o].job.sparse);

  // the llr's row request is held until granted
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_rts_row_req_i && !rts_llr_row_gnt_o |=> llr_rts_row_req_i);

endmodule

bind spt_rts spt_rts_checker u_spt_rts_checker (.*);

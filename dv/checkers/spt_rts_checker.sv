module spt_rts_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
#(
    parameter int unsigned RamGroups = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input spt_load_hdr_t                tse_hdr_i             [NumContexts],
    input logic          [ MetricW-1:0] tse_best_i            [NumContexts],
    input logic          [ SparseW-1:0] selected_q            [NumContexts],
    input logic          [ContextW-1:0] seq_ctx_q,
    input logic          [ContextW-1:0] apri_ctx_q,
    input logic          [ BitPosW-1:0] bit_q,
    input logic          [ BitPosW-1:0] apri_bit_q,
    input logic                         ram_ren,
    input logic          [ContextW-1:0] ram_raddr,
    input logic                         ram_ren_b             [  RamGroups],
    input logic          [ContextW-1:0] ram_raddr_b           [  RamGroups],
    input logic          [ContextW-1:0] ram_ctx_q             [  RamGroups],
    input logic                         ram_wen               [  RamGroups],
    input logic          [ContextW-1:0] ram_waddr             [  RamGroups],
    input logic                         leaf_valid_b,
    input logic                         rts_tse_start_done_o,
    input logic          [ContextW-1:0] rts_tse_start_ctx_o,
    input logic                         rts_tse_start_search_o,
    input logic          [ RadiusW-1:0] rts_tse_start_radius_o,
    input logic                         rts_tse_init_done_o,
    input logic                         llr_rts_row_req_i,
    input logic          [ContextW-1:0] llr_rts_row_ctx_i,
    input logic                         rts_llr_row_gnt_o,
    input logic                         tse_kill_i            [NumContexts]
);

  // no read of a row in the cycle it is written
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren_b[0] && ram_wen[0] |-> ram_raddr_b[0] != ram_waddr[0]);

  // the macro groups see one request
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ren |=> ram_ren_b[0] && ram_raddr_b[0] == $past(
      ram_raddr
  ));

  assert property (@(posedge clk) disable iff (!rst_n) !ram_ren |=> !ram_ren_b[0]);

  assert property (@(posedge clk) disable iff (!rst_n) apri_ctx_q == seq_ctx_q && apri_bit_q == bit_q);

  for (genvar group = 0; group < RamGroups; group++) begin : gen_group
    assert property (@(posedge clk) disable iff (!rst_n) ram_ctx_q[group] == seq_ctx_q);

    assert property (@(posedge clk) disable iff (!rst_n)
        ram_ren_b[group] == ram_ren_b[0] && ram_raddr_b[group] == ram_raddr_b[0] &&
        ram_wen[group] == ram_wen[0] && ram_waddr[group] == ram_waddr[0]);
  end

  // a constrained search starts inside the ml metric plus the clip radius, widened by at most
  // 128 v for a flagged element
  logic [RadiusW:0] start_bound;

  always_comb begin
    spt_slot_hdr_t job;
    job = tse_hdr_i[rts_tse_start_ctx_o].job;
    start_bound = (RadiusW + 1)'(tse_best_i[rts_tse_start_ctx_o]) + (RadiusW + 1)'(job.clip_radius) +
        (job.apri ? (RadiusW + 1)'(job.nvar) << 7 : '0);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_start_done_o && rts_tse_start_search_o |->
      (RadiusW + 1)'(rts_tse_start_radius_o) <= start_bound);

  assert property (@(posedge clk) disable iff (!rst_n) !(rts_tse_start_done_o && rts_tse_init_done_o));

  // at most K constrained searches an element
  assert property (@(posedge clk) disable iff (!rst_n)
      rts_tse_start_done_o && rts_tse_start_search_o |->
      selected_q[rts_tse_start_ctx_o] <= tse_hdr_i[rts_tse_start_ctx_o].job.sparse);

  // the llr's row request is held until granted, unless its context is killed
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_rts_row_req_i && !rts_llr_row_gnt_o && !tse_kill_i[llr_rts_row_ctx_i] |=> llr_rts_row_req_i);

endmodule

bind spt_rts spt_rts_checker #(.RamGroups(RamGroups)) u_spt_rts_checker (.*);

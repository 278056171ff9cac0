module spt_rts_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input spt_load_hdr_t                tse_hdr_i             [NumContexts],
    input logic          [ MetricW-1:0] tse_best_i            [NumContexts],
    input logic          [ SparseW-1:0] selected_q            [NumContexts],
    input logic          [ContextW-1:0] seq_ctx_q,
    input logic          [ContextW-1:0] apri_ctx_q,
    input logic          [ BitPosW-1:0] bit_q,
    input logic          [ BitPosW-1:0] apri_bit_q,
    input logic          [ContextW-1:0] lambda_ctx_q,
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

  // the copies of the sequencer's context and bit follow it
  assert property (@(posedge clk) disable iff (!rst_n)
      apri_ctx_q == seq_ctx_q && lambda_ctx_q == seq_ctx_q && apri_bit_q == bit_q);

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

bind spt_rts spt_rts_checker u_spt_rts_checker (
    .*,
    .selected_q  (u_seq.selected_q),
    .seq_ctx_q   (u_seq.seq_ctx_q),
    .bit_q       (u_seq.bit_q),
    .apri_bit_q  (u_seq.apri_bit_q),
    .lambda_ctx_q(u_lambda.ram_ctx_q[0])
);

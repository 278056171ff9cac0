module spt_llr_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             kill,
    input logic                             eng_egr_res_valid_o,
    input spt_result_beat_t                 eng_egr_res_o,
    input logic                             egr_eng_res_ready_i,
    input logic             [BitCountW-1:0] total_bits_q,
    input logic             [BitCountW-1:0] walk_index_q,
    input logic             [BitCountW-1:0] landed_q,
    input logic                             walk_active_q,
    input logic                             assembly_full_q,
    input logic             [ ContextW-1:0] ctx_q,
    input logic                             llr_rts_row_req_o,
    input logic                             rts_llr_row_gnt_i,
    input logic                             rts_llr_row_valid_i,
    input logic                             row_wait,
    input logic                             valid_m2,
    input logic             [     LlrW-1:0] byte_m2,
    input spt_load_hdr_t                    hdr_q
);

  logic [1:0] row_read_q;
  logic [ContextW-1:0] row_ctx_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_read_q <= '0;
    end else begin
      row_read_q <= {row_read_q[0], llr_rts_row_req_o && rts_llr_row_gnt_i};
    end
  end

  always_ff @(posedge clk) begin
    row_ctx_q[0] <= ctx_q;
    row_ctx_q[1] <= row_ctx_q[0];
  end

  // the row taken while waiting is the one read for the waiting context
  assert property (@(posedge clk) disable iff (!rst_n)
      row_wait && rts_llr_row_valid_i |-> row_read_q[1] && row_ctx_q[1] == ctx_q);

  // an offered beat stays unchanged until taken, unless its context is killed
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_egr_res_valid_o && !egr_eng_res_ready_i && !kill |=>
      eng_egr_res_valid_o && $stable(
      eng_egr_res_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_egr_res_valid_o |-> eng_egr_res_o.bytes inside {[1 : 16]} &&
      (eng_egr_res_o.last || eng_egr_res_o.bytes == 5'd16));

  // bits are issued once and land in order
  assert property (@(posedge clk) disable iff (!rst_n) walk_active_q |-> walk_index_q < total_bits_q);

  assert property (@(posedge clk) disable iff (!rst_n) landed_q <= walk_index_q);

  assert property (@(posedge clk) disable iff (!rst_n) walk_active_q |-> !assembly_full_q);

  // the extrinsic byte never passes the clip level
  assert property (@(posedge clk) disable iff (!rst_n) valid_m2 |-> $signed(
      byte_m2
  ) <= $signed(
      {1'b0, hdr_q.job.clip}
  ) && $signed(
      byte_m2
  ) >= -$signed(
      {1'b0, hdr_q.job.clip}
  ))
  else $error("llr byte %0d outside the clip %0d", $signed(byte_m2), hdr_q.job.clip);

endmodule

bind spt_llr spt_llr_checker u_spt_llr_checker (
    .*,
    .row_wait(state_q == LlrWait)
);

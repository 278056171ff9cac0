module spt_egress_out_checker
  import spt_pkg::*;
  import spt_egress_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic        [            NumTenants-1:0]      flush,
    input logic        [            NumTenants-1:0]      head_done,
    input logic        [            NumTenants-1:0]      llr_tenant_ready,
    input logic                                          tready,
    input logic                                          select,
    input spt_tenant_t                                   sel,
    input logic                                          pending,
    input logic                                          first_read,
    input logic                                          next_read,
    input logic        [            NumTenants-1:0]      stream_port,
    input logic        [            NumTenants-1:0]      pf_read,
    input logic        [            NumTenants-1:0]      data_rd_en,
    input logic        [            NumTenants-1:0][1:0] pf_state,
    input logic                                          fifo_push,
    input logic                                          fifo_pop,
    input logic        [$clog2(OutFifoDepth+1)-1:0]      fifo_count,
    input logic        [                 BeatW-1:0]      reads_left,
    input logic                                          second_held,
    input spt_tenant_t                                   cur_tenant,
    input logic                                          stream_c,
    input logic        [                 BeatW-1:0]      stream_beat_c
);

  localparam int unsigned ProgressBound = 48;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // element start
  a_select_ready :
  assert property (select |-> llr_tenant_ready[sel] && !flush[sel]);
  a_select_idle :
  assert property (select |-> !pending);
  a_select_full :
  assert property (select |-> pf_state[sel] == 2'd3);

  // one read a cycle on each tenant's port, stream reads on the port of the element on the output
  a_stream_onehot :
  assert property ($onehot0({first_read, next_read}));
  a_stream_port :
  assert property ($onehot0(stream_port) && (stream_port != '0) == (first_read || next_read));
  a_port_shared :
  assert property ((stream_port & pf_read) == '0);
  a_port_enable :
  assert property (data_rd_en == (stream_port | pf_read));
  a_next_owner :
  assert property (next_read |-> stream_port == NumTenants'(1) << cur_tenant);
  a_first_owner :
  assert property (first_read |-> select && stream_port == NumTenants'(1) << sel);

  // beat fifo
  a_fifo_range :
  assert property (32'(fifo_count) <= OutFifoDepth);
  a_fifo_overflow :
  assert property (fifo_push && !fifo_pop |-> 32'(fifo_count) < OutFifoDepth);
  a_fifo_underflow :
  assert property (fifo_pop |-> fifo_count != '0 || fifo_push);
  a_reads_range :
  assert property (reads_left <= 2'd1);

  // stream data returns beats 2 and 3 only
  a_stream_beat :
  assert property (stream_c |-> stream_beat_c >= 2'd2);

  // the read-ahead of a tenant is a fixed sequence of two reads
  for (genvar t = 0; t < NumTenants; t++) begin : g_read_ahead
    a_second_read :
    assert property (pf_read[t] && pf_state[t] == 2'd0 && !flush[t] |=>
                     pf_read[t] || flush[t]);
    a_full_after_reads :
    assert property (pf_read[t] && pf_state[t] == 2'd1 ##1 !flush[t] ##1 !flush[t] |=>
                     pf_state[t] == 2'd3);
  end

  // a complete head with a ready consumer leaves within a bounded number of cycles
  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    logic [7:0] wait_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!head_done[t] || flush[t] || (select && sel == spt_tenant_t'(t))) begin
        wait_q <= '0;
      end else if (llr_tenant_ready[t] && tready) begin
        wait_q <= wait_q + 1'b1;
      end
    end
    a_progress :
    assert property (wait_q < 8'(ProgressBound));
  end

  c_fifo_full :
  cover property (32'(fifo_count) == OutFifoDepth);

endmodule

bind spt_egress_out spt_egress_out_checker u_spt_egress_out_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush_i),
    .head_done       (head_done_i),
    .llr_tenant_ready(llr_tenant_ready_i),
    .tready          (m_axis_llr_tready_i),
    .select          (select),
    .sel             (sel),
    .pending         (pending),
    .first_read      (first_read),
    .next_read       (next_read),
    .stream_port     (stream_port),
    .pf_read         (pf_read),
    .data_rd_en      (data_rd_en_o),
    .pf_state        (pf_state_q),
    .fifo_push       (fifo_push),
    .fifo_pop        (fifo_pop),
    .fifo_count      (fifo_count_q),
    .reads_left      (reads_left_q),
    .second_held     (second_held_q),
    .cur_tenant      (cur_tenant_q),
    .stream_c        (stream_c),
    .stream_beat_c   (stream_beat_c)
);

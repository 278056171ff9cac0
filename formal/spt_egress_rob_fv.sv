module spt_egress_rob_fv
  import spt_pkg::*;
#(
    parameter int unsigned Entries = 4,
    parameter int unsigned IndexW  = $clog2(Entries)
) (
    input logic              clk,
    input logic              alloc_request,
    input logic              alloc_tenant,
    input logic              set_request,
    input logic              set_tenant,
    input logic [IndexW-1:0] set_index,
    input logic              retire_request,
    input logic              retire_tenant,
    input logic [       1:0] flush
);

  localparam int unsigned SeqW = IndexW + 1;

  typedef logic [SeqW-1:0] seq_t;

  logic                               init_q = 1'b1;
  logic                               rst_n;
  logic [NumTenants-1:0]              flush_in;
  logic                               set;
  logic                               retire;
  logic [NumTenants-1:0][ IndexW-1:0] head;
  logic [NumTenants-1:0]              head_done;

  // allocation and completion shadow per tenant
  seq_t [           1:0]              alloc_q;
  seq_t [           1:0]              oldest_q;
  logic [           1:0][Entries-1:0] done_q;
  logic [           1:0][     SeqW:0] used;
  logic [           1:0][Entries-1:0] pending_clear;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end
  assign rst_n = !init_q;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      pending_clear[t] = '0;
      if (dut.clear_q && dut.clear_tenant_q == spt_tenant_t'(t)) begin
        pending_clear[t][dut.clear_index_q] = 1'b1;
      end
    end
  end

  always_comb begin
    flush_in = {2'b00, flush};
    for (int unsigned t = 0; t < 2; t++) begin
      used[t] = (SeqW + 1)'(seq_t'(alloc_q[t] - oldest_q[t]));
    end
  end

  function automatic logic [SeqW:0] age(seq_t oldest, logic [IndexW-1:0] index);
    return (SeqW + 1)'(seq_t'(SeqW'(index) - oldest) & seq_t'(Entries - 1));
  endfunction

  // an element completes once, after its entry was allocated, and the head retires once complete
  always_comb begin
    set = set_request && rst_n && age(oldest_q[set_tenant], set_index) < used[set_tenant] &&
        !done_q[set_tenant][set_index];
    retire = retire_request && rst_n && head_done[retire_tenant] && !flush[retire_tenant];
  end

  spt_egress_rob #(
      .Entries(Entries),
      .IndexW (IndexW)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush_i        (flush_in),
      .set_i          (set),
      .set_tenant_i   ({1'b0, set_tenant}),
      .set_index_i    (set_index),
      .retire_i       (retire),
      .retire_tenant_i({1'b0, retire_tenant}),
      .head_o         (head),
      .head_done_o    (head_done)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q  <= '0;
      oldest_q <= '0;
      done_q   <= '0;
    end else begin
      for (int unsigned t = 0; t < 2; t++) begin
        if (flush[t]) begin
          alloc_q[t]  <= '0;
          oldest_q[t] <= '0;
          done_q[t]   <= '0;
        end else begin
          if (alloc_request && alloc_tenant == 1'(t) && used[t] < (SeqW + 1)'(Entries)) begin
            alloc_q[t] <= alloc_q[t] + 1'b1;
          end
          if (set && set_tenant == 1'(t)) begin
            done_q[t][set_index] <= 1'b1;
          end
          if (retire && retire_tenant == 1'(t)) begin
            done_q[t][oldest_q[t][IndexW-1:0]] <= 1'b0;
            oldest_q[t] <= oldest_q[t] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned t = 0; t < 2; t++) begin
        // in order: the head is the oldest element, and it is offered only once complete
        assert (head[t] == oldest_q[t][IndexW-1:0]);
        assert (head_done[t] == (used[t] != '0 && done_q[t][oldest_q[t][IndexW-1:0]]));
        // once each: a flag is set only by its own completion and cleared in the cycle after its
        // retirement
        assert (dut.complete_q[t] == (done_q[t] | pending_clear[t]));
        assert (used[t] <= (SeqW + 1)'(Entries));
        for (int unsigned i = 0; i < Entries; i++) begin
          assert (!done_q[t][i] || age(oldest_q[t], IndexW'(i)) < used[t]);
        end
      end
      cover (retire && retire_tenant == 1'b0 && oldest_q[0] == seq_t'(Entries));
      cover (retire && retire_tenant == 1'b1 && done_q[1] == '1);
    end
  end

endmodule

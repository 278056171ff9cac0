module spt_rr_pick #(
    parameter int unsigned Count    = 4,
    parameter bit          HoldLast = 1'b0
) (
    input  logic [        Count-1:0] request_i,
    input  logic [$clog2(Count)-1:0] last_i,
    output logic                     valid_o,
    output logic [$clog2(Count)-1:0] index_o
);

  localparam int unsigned IndexW = $clog2(Count);

  // The candidate index wraps at the index width, so a count that is not a power of two would
  // read requests past the top.
  if (Count < 2 || Count != 2 ** IndexW) begin : g_count
    $error("spt_rr_pick: Count must be a power of two, at least 2");
  end

  assign valid_o = |request_i;

  // first requester after the last pick, the last pick itself lowest
  // With HoldLast the index stays at the last pick while nothing is requested, otherwise it is zero.
  always_comb begin
    index_o = HoldLast ? last_i : '0;
    for (int offset = Count; offset >= 1; offset--) begin
      logic [IndexW-1:0] candidate;
      candidate = last_i + IndexW'(offset);
      if (request_i[candidate]) index_o = candidate;
    end
  end

endmodule

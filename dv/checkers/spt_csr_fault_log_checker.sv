module spt_csr_fault_log_checker
  import spt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       desc_csr_fault_valid_i,
    input logic [4:0] fault_log_count_q,
    input logic       fault_log_lost_q
);

  import "DPI-C" function void spt_collision_seen(input int kind);

  localparam logic [4:0] LogDepth = 5'd16;
  localparam int KindFaultPop = 10;

  logic fault_at_full_q;
  logic lost_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_at_full_q <= 1'b0;
      lost_before_q   <= 1'b0;
    end else begin
      fault_at_full_q <= desc_csr_fault_valid_i && fault_log_count_q == LogDepth;
      lost_before_q   <= fault_log_lost_q;
    end
  end

  // a fault that meets a full log leaves it full, logged under a pop of the same cycle or lost
  assert property (@(posedge clk) disable iff (!rst_n) fault_at_full_q |-> fault_log_count_q == LogDepth);

  // logged without the lost flag rising, so a pop made room in that cycle
  always_ff @(posedge clk) begin
    if (rst_n && fault_at_full_q && !lost_before_q && !fault_log_lost_q)
      spt_collision_seen(KindFaultPop);
  end

endmodule

bind spt_csr spt_csr_fault_log_checker u_spt_csr_fault_log_checker (.*);

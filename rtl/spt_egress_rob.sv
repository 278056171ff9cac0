module spt_egress_rob
  import spt_pkg::*;
#(
    parameter int unsigned Entries = RobDepth,
    parameter int unsigned IndexW  = $clog2(Entries)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush_i,

    input logic                     set_i,
    input spt_tenant_t              set_tenant_i,
    input logic        [IndexW-1:0] set_index_i,

    input logic        retire_i,
    input spt_tenant_t retire_tenant_i,

    output logic [NumTenants-1:0][IndexW-1:0] head_o,
    output logic [NumTenants-1:0]             head_done_o
);

  logic        [NumTenants-1:0][Entries-1:0] complete_q;
  logic        [NumTenants-1:0][ IndexW-1:0] head_q;
  logic                                      clear_q;
  spt_tenant_t                               clear_tenant_q;
  logic        [    IndexW-1:0]              clear_index_q;

  // The flag of a retired head is cleared one cycle after the retirement, because the retirement
  // depends on the output ports and would otherwise decode all flags from them. The head moves at
  // once, and the entry cannot complete again before the flag is clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q        <= 1'b0;
      clear_tenant_q <= '0;
      clear_index_q  <= '0;
    end else begin
      clear_q <= retire_i;
      if (retire_i) begin
        clear_tenant_q <= retire_tenant_i;
        clear_index_q  <= head_q[retire_tenant_i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
      head_q     <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          complete_q[t] <= '0;
          head_q[t]     <= '0;
        end else begin
          if (set_i && set_tenant_i == spt_tenant_t'(t)) begin
            complete_q[t][set_index_i] <= 1'b1;
          end
          if (clear_q && clear_tenant_q == spt_tenant_t'(t)) begin
            complete_q[t][clear_index_q] <= 1'b0;
          end
          if (retire_i && retire_tenant_i == spt_tenant_t'(t)) begin
            head_q[t] <= head_q[t] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      head_done_o[t] = complete_q[t][head_q[t]];
    end
  end

  assign head_o = head_q;

endmodule

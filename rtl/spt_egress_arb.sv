module spt_egress_arb
  import spt_pkg::*;
#(
    parameter int unsigned EngineInputs = NumEngines
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [EngineInputs-1:0] res_valid_i,
    input  spt_result_beat_t [EngineInputs-1:0] res_i,
    output logic             [EngineInputs-1:0] res_ready_o,
    output logic                                grant_valid_o,
    output spt_tenant_t                         grant_tenant_o,
    output logic                                beat_valid_o,
    output spt_result_beat_t                    beat_o
);

  localparam int unsigned InputW = EngineInputs > 1 ? $clog2(EngineInputs) : 1;

  logic             [EngineInputs-1:0] above_last;
  logic             [EngineInputs-1:0] masked;
  logic             [      InputW-1:0] pick;
  logic             [      InputW-1:0] last_q;
  logic                                any_valid;
  logic                                beat_valid_q;
  spt_result_beat_t                    beat_q;

  function automatic logic [InputW-1:0] lowest(logic [EngineInputs-1:0] request);
    lowest = '0;
    for (int i = EngineInputs - 1; i >= 0; i--) begin
      if (request[i]) begin
        lowest = InputW'(i);
      end
    end
  endfunction

  // round robin, starting after the last grant
  always_comb begin
    for (int unsigned i = 0; i < EngineInputs; i++) begin
      above_last[i] = InputW'(i) > last_q;
    end
    masked      = res_valid_i & above_last;
    any_valid   = |res_valid_i;
    pick        = |masked ? lowest(masked) : lowest(res_valid_i);
    res_ready_o = '0;
    if (any_valid) begin
      res_ready_o[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q       <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= any_valid;
      if (any_valid) begin
        last_q <= pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (any_valid) begin
      beat_q <= res_i[pick];
    end
  end

  assign grant_valid_o  = any_valid;
  assign grant_tenant_o = res_i[pick].tenant;
  assign beat_valid_o   = beat_valid_q;
  assign beat_o         = beat_q;

endmodule

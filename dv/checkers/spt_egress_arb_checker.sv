module spt_egress_arb_checker
  import spt_pkg::*;
#(
    parameter int unsigned EngineInputs = NumEngines
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic             [EngineInputs-1:0] res_valid,
    input spt_result_beat_t [EngineInputs-1:0] res,
    input logic             [EngineInputs-1:0] res_ready,
    input logic                                beat_valid,
    input spt_result_beat_t                    beat
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // one grant a cycle, to an offering engine, whenever one offers
  a_grant_onehot :
  assert property ($onehot0(res_ready));
  a_grant_valid :
  assert property ((res_ready & ~res_valid) == '0);
  a_work_conserving :
  assert property (|res_valid |-> |res_ready);
  a_capture :
  assert property (|res_ready |=> beat_valid);
  a_capture_idle :
  assert property (!(|res_valid) |=> !beat_valid);

  for (genvar e = 0; e < EngineInputs; e++) begin : g_engine
    spt_result_beat_t held_q;
    always_ff @(posedge clk) begin
      held_q <= res[e];
    end
    a_capture_data :
    assert property (res_ready[e] |=> beat == held_q);

    // an offered beat waits at most one grant of every other engine
    logic [$clog2(EngineInputs+1):0] wait_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!res_valid[e] || res_ready[e]) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end
    a_grant_bound :
    assert property (wait_q < ($clog2(EngineInputs + 1) + 1)'(EngineInputs));
  end

endmodule

bind spt_egress_arb spt_egress_arb_checker #(
    .EngineInputs(EngineInputs)
) u_spt_egress_arb_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .res_valid (res_valid_i),
    .res       (res_i),
    .res_ready (res_ready_o),
    .beat_valid(beat_valid_o),
    .beat      (beat_o)
);

module tb_spt_rot_mac;

  import spt_pkg::*;

  // set from syn/config.mk by the Makefile
  parameter int unsigned ReducedLanes = 0;

  if (ReducedLanes < 2 || ReducedLanes >= NumPorts) begin : g_reduced_lanes
    $error("tb_spt_rot_mac: ReducedLanes must be 2 to 63");
  end

  logic clk;
  logic reduced_done;
  logic full_done;
  int reduced_errors;
  int full_errors;
  longint reduced_latency;
  longint full_latency;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_spt_rot_mac_run #(
      .LaneCount(ReducedLanes)
  ) u_reduced (
      .clk      (clk),
      .done_o   (reduced_done),
      .errors_o (reduced_errors),
      .latency_o(reduced_latency)
  );

  tb_spt_rot_mac_run #(
      .LaneCount(NumPorts)
  ) u_full (
      .clk      (clk),
      .done_o   (full_done),
      .errors_o (full_errors),
      .latency_o(full_latency)
  );

  initial begin
    int errors;
    wait (reduced_done && full_done);
    errors = reduced_errors + full_errors;

    // the unit relies on the pipeline length, so a reduced layout must keep it
    if (reduced_latency != full_latency) begin
      $display("ERROR latency %0d at %0d lanes, %0d at %0d", reduced_latency, ReducedLanes,
               full_latency, NumPorts);
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #10000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule

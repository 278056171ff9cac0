module tb_spt_qrd_pivot;

  import spt_qrd_pkg::*;

  // set from syn/config.mk by the Makefile
  parameter int unsigned ReducedLanes = 0;

  if (ReducedLanes < 2 || ReducedLanes >= Lanes) begin : g_reduced_lanes
    $error("tb_spt_qrd_pivot: ReducedLanes must be 2 to 15");
  end

  logic clk;
  logic reduced_done;
  logic full_done;
  int   reduced_errors;
  int   full_errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_spt_qrd_pivot_run #(
      .LaneCount(ReducedLanes)
  ) u_reduced (
      .clk     (clk),
      .done_o  (reduced_done),
      .errors_o(reduced_errors)
  );

  tb_spt_qrd_pivot_run #(
      .LaneCount(Lanes)
  ) u_full (
      .clk     (clk),
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  initial begin
    wait (reduced_done && full_done);
    if (reduced_errors + full_errors == 0) $display("PASS");
    else $display("FAIL %0d errors", reduced_errors + full_errors);
    $finish;
  end

  initial begin
    #10000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule

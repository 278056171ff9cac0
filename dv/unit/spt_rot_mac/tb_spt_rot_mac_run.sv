module tb_spt_rot_mac_run
  import spt_pkg::*;
#(
    parameter int unsigned LaneCount = NumPorts,
    parameter int unsigned Beats     = 4000
) (
    input  logic   clk,
    output logic   done_o,
    output int     errors_o,
    output longint latency_o
);

  import "DPI-C" function void spt_rot_mac_ref(
    input int lanes,
    input int q[128],
    input int y[128],
    output int ybar[2]
  );

  localparam int unsigned CtrlW = 16;
  localparam int MaxReported = 10;

  // operand draws
  typedef enum int {
    DrawUniform,
    DrawExtreme,
    DrawCoherent,
    DrawSmall,
    DrawTie,
    DrawCount
  } draw_e;

  typedef struct {
    logic [CtrlW-1:0] ctrl;
    int re;
    int im;
    longint cycle;
  } expect_t;

  logic rst_n;
  logic in_valid;
  logic [CtrlW-1:0] in_ctrl;
  spt_cplx16_t [LaneCount-1:0] in_q;
  spt_cplx16_t [LaneCount-1:0] in_y;
  logic out_valid;
  logic [CtrlW-1:0] out_ctrl;
  spt_cplx24_t out_ybar;

  spt_rot_mac #(
      .CtrlW    (CtrlW),
      .LaneCount(LaneCount)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_ctrl_i  (in_ctrl),
      .in_q_i     (in_q),
      .in_y_i     (in_y),
      .out_valid_o(out_valid),
      .out_ctrl_o (out_ctrl),
      .out_ybar_o (out_ybar)
  );

  expect_t expected[$];
  int errors;
  int accepted;
  int delivered;
  int saturated;
  longint cycle;
  longint latency;
  logic checking;

  function automatic logic signed [15:0] extreme_code();
    case ($urandom_range(
        5
    ))
      0: return -16'sd32768;
      1: return -16'sd32767;
      2: return -16'sd1;
      3: return 16'sd0;
      4: return 16'sd1;
      default: return 16'sd32767;
    endcase
  endfunction

  function automatic logic signed [15:0] signed_max(logic negative);
    return negative ? -16'sd32768 : 16'sd32767;
  endfunction

  task automatic draw_operands(input draw_e draw);
    logic [3:0] signs;
    signs = 4'($urandom());
    in_q  = '0;
    in_y  = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      case (draw)
        DrawUniform: begin
          in_q[lane] = spt_cplx16_t'($urandom());
          in_y[lane] = spt_cplx16_t'($urandom());
        end
        DrawExtreme: begin
          in_q[lane].re = extreme_code();
          in_q[lane].im = extreme_code();
          in_y[lane].re = extreme_code();
          in_y[lane].im = extreme_code();
        end
        DrawCoherent: begin
          in_q[lane].re = signed_max(signs[0]);
          in_q[lane].im = signed_max(signs[1]);
          in_y[lane].re = signed_max(signs[2]);
          in_y[lane].im = signed_max(signs[3]);
        end
        DrawSmall: begin
          in_q[lane].re = 16'(int'($urandom_range(2046)) - 1023);
          in_q[lane].im = 16'(int'($urandom_range(2046)) - 1023);
          in_y[lane].re = 16'(int'($urandom_range(2046)) - 1023);
          in_y[lane].im = 16'(int'($urandom_range(2046)) - 1023);
        end
        default: ;
      endcase
    end

    // A tie puts a sum of k * 2048 + 1024 on one part through lane 0 alone, with k of either sign.
    if (draw == DrawTie) begin
      in_q[0].re = 16'sd1;
      in_y[0].re = 16'(int'($urandom_range(30)) * 2048 - 30720 + 1024);
      in_y[0].im = 16'(int'($urandom_range(30)) * 2048 - 30720 - 1024);
    end
  endtask

  task automatic predict();
    int q[128];
    int y[128];
    int ybar[2];
    expect_t entry;
    for (int index = 0; index < 128; index++) begin
      q[index] = 0;
      y[index] = 0;
    end
    for (int lane = 0; lane < LaneCount; lane++) begin
      q[2*lane]   = int'(in_q[lane].re);
      q[2*lane+1] = int'(in_q[lane].im);
      y[2*lane]   = int'(in_y[lane].re);
      y[2*lane+1] = int'(in_y[lane].im);
    end
    spt_rot_mac_ref(LaneCount, q, y, ybar);
    if (ybar[0] == 8388607 || ybar[0] == -8388608 || ybar[1] == 8388607 || ybar[1] == -8388608) begin
      saturated++;
    end
    entry.ctrl  = in_ctrl;
    entry.re    = ybar[0];
    entry.im    = ybar[1];
    entry.cycle = cycle;
    expected.push_back(entry);
  endtask

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReported) $display("ERROR lanes=%0d cycle %0d: %s", LaneCount, cycle, text);
  endtask

  // outputs against the queue, in order and at one latency
  task automatic check_outputs();
    expect_t entry;
    if (!out_valid) return;
    delivered++;
    if (expected.size() == 0) begin
      report($sformatf("output ctrl %0d with nothing expected", out_ctrl));
      return;
    end
    entry = expected.pop_front();
    if (latency < 0) latency = cycle - entry.cycle;
    if (cycle - entry.cycle != latency) begin
      report($sformatf("latency %0d, first was %0d", cycle - entry.cycle, latency));
    end
    if (out_ctrl !== entry.ctrl) begin
      report($sformatf("ctrl %0d, expected %0d", out_ctrl, entry.ctrl));
    end
    if (int'(out_ybar.re) !== entry.re || int'(out_ybar.im) !== entry.im) begin
      report($sformatf(
             "beat %0d ybar (%0d, %0d), expected (%0d, %0d)",
             entry.ctrl,
             int'(out_ybar.re),
             int'(out_ybar.im),
             entry.re,
             entry.im
             ));
    end
  endtask

  task automatic step(input logic valid, input draw_e draw, input logic reset_n = 1'b1);
    @(negedge clk);
    cycle++;
    if (checking) check_outputs();
    checking = checking || !reset_n;
    rst_n    = reset_n;
    in_valid = valid;
    in_ctrl  = CtrlW'($urandom());
    draw_operands(valid ? draw : DrawUniform);
    if (valid && rst_n) begin
      in_ctrl = CtrlW'(accepted);
      accepted++;
      predict();
    end
  endtask

  initial begin
    int   seed;
    int   run;
    logic reset_done;
    errors = 0;
    accepted = 0;
    delivered = 0;
    saturated = 0;
    cycle = 0;
    latency = -1;
    done_o = 1'b0;
    errors_o = 0;
    latency_o = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 131 + LaneCount));

    reset_done = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_ctrl = '0;
    in_q = '0;
    in_y = '0;
    repeat (4) step(1'b1, DrawUniform, 1'b0);

    // bursts of each draw with random gaps
    while (accepted < Beats) begin
      draw_e draw;
      draw = draw_e'($urandom_range(DrawCount - 1));
      run  = 1 + $urandom_range(40);
      for (int beat = 0; beat < run; beat++) begin
        step($urandom_range(3) != 0, draw);
      end

      // Reset in mid-traffic drops the beats in flight. The beats offered during it must not be
      // taken, and the one offered as it ends must be.
      if (accepted >= Beats / 2 && !reset_done) begin
        reset_done = 1'b1;
        for (int beat = 0; beat < 3; beat++) begin
          step(1'b1, DrawUniform, 1'b0);
          expected.delete();
        end
        step(1'b1, DrawUniform);
      end
    end
    repeat (16) step(1'b0, DrawUniform);

    if (expected.size() != 0) report($sformatf("%0d beats never came out", expected.size()));
    if (saturated == 0 && LaneCount > 8) report("no beat saturated");
    $display("lanes %0d: %0d beats in, %0d out, latency %0d cycles, %0d saturated", LaneCount,
             accepted, delivered, latency, saturated);
    errors_o  = errors;
    latency_o = latency;
    done_o    = 1'b1;
  end

endmodule

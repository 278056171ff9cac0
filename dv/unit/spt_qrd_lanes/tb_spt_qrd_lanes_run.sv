module tb_spt_qrd_lanes_run
  import spt_pkg::*;
  import spt_qrd_pkg::*;
#(
    parameter int unsigned LaneCount = Lanes,
    parameter int unsigned Ops       = 6000
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  import "DPI-C" function void spt_qrd_lanes_update(
    input int lanes,
    input int a[32],
    input int q[32],
    input int r[2],
    output int out[32]
  );
  import "DPI-C" function void spt_qrd_lanes_dot(
    input int lanes,
    input int a[32],
    input int q[32],
    inout longint sum_re,
    inout longint sum_im
  );
  import "DPI-C" function int spt_qrd_lanes_r(input longint sum);

  localparam int MaxReported = 10;
  // stages of the update result and the dot sum
  localparam longint ChunkLatency = 4;
  localparam longint DotLatency = 5;
  localparam int EntryMax = 2 ** (QrdEntryW - 1) - 1;
  localparam int EntryMin = -(2 ** (QrdEntryW - 1));

  typedef enum int {
    DrawUniform,
    DrawExtreme,
    DrawCoherent,
    DrawTypical,
    DrawCount
  } draw_e;

  // one expected beat of the write, pivot or dot port
  typedef struct {
    logic [ColumnW-1:0] col;
    logic [ChunkW-1:0] chunk;
    logic last;
    logic norm;
    int data[32];
    longint cycle;
  } expect_t;

  logic rst_n;
  logic op_valid;
  spt_qrd_op_t op;
  spt_cplx24_t op_r;
  spt_qrd_entry_t [LaneCount-1:0] ram_rdata;
  spt_cplx16_t [LaneCount-1:0] q_chunk;
  logic wr_en;
  logic [ColumnW-1:0] wr_col;
  logic [ChunkW-1:0] wr_chunk;
  spt_qrd_entry_t [LaneCount-1:0] wr_data;
  logic piv_valid;
  logic piv_norm;
  logic [ChunkW-1:0] piv_chunk;
  logic piv_last;
  spt_qrd_entry_t [LaneCount-1:0] piv_data;
  logic dot_valid;
  logic [ColumnW-1:0] dot_col;
  spt_cplx24_t dot_r;

  spt_qrd_lanes #(
      .LaneCount(LaneCount)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid_i (op_valid),
      .op_i       (op),
      .op_r_i     (op_r),
      .ram_rdata_i(ram_rdata),
      .q_chunk_i  (q_chunk),
      .wr_en_o    (wr_en),
      .wr_col_o   (wr_col),
      .wr_chunk_o (wr_chunk),
      .wr_data_o  (wr_data),
      .piv_valid_o(piv_valid),
      .piv_norm_o (piv_norm),
      .piv_chunk_o(piv_chunk),
      .piv_last_o (piv_last),
      .piv_data_o (piv_data),
      .dot_valid_o(dot_valid),
      .dot_col_o  (dot_col),
      .dot_r_o    (dot_r)
  );

  expect_t wr_expected[$];
  expect_t piv_expected[$];
  expect_t dot_expected[$];
  int errors;
  int issued[5];
  int checked_wr;
  int checked_piv;
  int checked_dot;
  int saturated_updates;
  int saturated_dots;
  longint cycle;

  // the dot column in progress
  logic dot_open;
  logic [ChunkW-1:0] dot_next_chunk;
  logic [ColumnW-1:0] dot_column;
  longint dot_sum_re;
  longint dot_sum_im;
  draw_e dot_draw;
  logic checking;

  function automatic int entry_extreme();
    case ($urandom_range(
        6
    ))
      0: return EntryMin;
      1: return EntryMin + 1;
      2: return -1;
      3: return 0;
      4: return 1;
      5: return 2 ** 14;
      default: return EntryMax;
    endcase
  endfunction

  function automatic int q_extreme();
    case ($urandom_range(
        7
    ))
      0: return -32768;
      1: return -32767;
      2: return -16384;
      3: return -1;
      4: return 0;
      5: return 1;
      6: return 16384;
      default: return 32767;
    endcase
  endfunction

  function automatic int draw_entry(draw_e draw, logic negative);
    case (draw)
      DrawUniform: return int'($urandom_range(2 ** QrdEntryW - 1)) + EntryMin;
      DrawExtreme: return entry_extreme();
      DrawCoherent: return negative ? EntryMin : EntryMax;
      default: return int'($urandom_range(2 ** 21)) - 2 ** 20;
    endcase
  endfunction

  function automatic int draw_q(draw_e draw, logic negative);
    case (draw)
      DrawUniform: return int'($urandom_range(65535)) - 32768;
      DrawExtreme: return q_extreme();
      DrawCoherent: return negative ? -32768 : 32767;
      default: return int'($urandom_range(2 ** 15)) - 2 ** 14;
    endcase
  endfunction

  task automatic draw_operands(input draw_e draw);
    logic [5:0] signs;
    signs   = 6'($urandom());
    op_r.re = RW'(draw_entry(draw, signs[0]));
    op_r.im = RW'(draw_entry(draw, signs[1]));
    for (int lane = 0; lane < LaneCount; lane++) begin
      ram_rdata[lane].re = QrdEntryW'(draw_entry(draw, signs[2]));
      ram_rdata[lane].im = QrdEntryW'(draw_entry(draw, signs[3]));
      q_chunk[lane].re   = 16'(draw_q(draw, signs[4]));
      q_chunk[lane].im   = 16'(draw_q(draw, signs[5]));
    end
  endtask

  task automatic operand_arrays(output int a[32], output int q[32]);
    for (int index = 0; index < 32; index++) begin
      a[index] = 0;
      q[index] = 0;
    end
    for (int lane = 0; lane < LaneCount; lane++) begin
      a[2*lane]   = int'(ram_rdata[lane].re);
      a[2*lane+1] = int'(ram_rdata[lane].im);
      q[2*lane]   = int'(q_chunk[lane].re);
      q[2*lane+1] = int'(q_chunk[lane].im);
    end
  endtask

  task automatic predict();
    int a[32];
    int q[32];
    int r[2];
    expect_t entry;
    operand_arrays(a, q);
    entry.col   = op.col;
    entry.chunk = op.chunk;
    entry.last  = op.last;
    entry.norm  = op.pivot;
    entry.cycle = cycle;
    issued[int'(op.op)+int'(op.pivot)*3]++;
    case (op.op)
      OpUpdate: begin
        r[0] = int'(op_r.re);
        r[1] = int'(op_r.im);
        spt_qrd_lanes_update(LaneCount, a, q, r, entry.data);
        for (int index = 0; index < 2 * LaneCount; index++) begin
          if (entry.data[index] == EntryMax || entry.data[index] == EntryMin) begin
            saturated_updates++;
            break;
          end
        end
        if (op.pivot) piv_expected.push_back(entry);
        else wr_expected.push_back(entry);
      end
      OpCopy: begin
        entry.data = a;
        piv_expected.push_back(entry);
      end
      default: begin
        if (op.chunk == '0) begin
          dot_sum_re = 0;
          dot_sum_im = 0;
        end
        spt_qrd_lanes_dot(LaneCount, a, q, dot_sum_re, dot_sum_im);
        if (op.last) begin
          entry.data[0] = spt_qrd_lanes_r(dot_sum_re);
          entry.data[1] = spt_qrd_lanes_r(dot_sum_im);
          if (entry.data[0] == EntryMax || entry.data[0] == EntryMin ||
              entry.data[1] == EntryMax || entry.data[1] == EntryMin) begin
            saturated_dots++;
          end
          dot_expected.push_back(entry);
        end
      end
    endcase
  endtask

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReported) $display("ERROR lanes=%0d cycle %0d: %s", LaneCount, cycle, text);
  endtask

  function automatic string chunk_text(spt_qrd_entry_t [LaneCount-1:0] data, int expected[32]);
    string text;
    text = "";
    for (int lane = 0; lane < LaneCount; lane++) begin
      text = {
        text,
        $sformatf(
            " (%0d, %0d)/(%0d, %0d)",
            int'(data[lane].re),
            int'(data[lane].im),
            expected[2*lane],
            expected[2*lane+1]
        )
      };
    end
    return text;
  endfunction

  function automatic logic chunk_differs(spt_qrd_entry_t [LaneCount-1:0] data, int expected[32]);
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (int'(data[lane].re) !== expected[2*lane] || int'(data[lane].im) !== expected[2*lane+1]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic take(ref expect_t queue[$], input longint latency, input string port,
                      output expect_t entry, output logic found);
    found = 1'b0;
    if (queue.size() == 0) begin
      report($sformatf("%s output with nothing expected", port));
      return;
    end
    entry = queue.pop_front();
    found = 1'b1;
    if (cycle - entry.cycle != latency) begin
      report($sformatf("%s latency %0d, expected %0d", port, cycle - entry.cycle, latency));
    end
  endtask

  task automatic check_outputs();
    expect_t entry;
    logic found;
    if (wr_en) begin
      take(wr_expected, ChunkLatency, "write", entry, found);
      if (found) begin
        checked_wr++;
        if (wr_col !== entry.col || wr_chunk !== entry.chunk) begin
          report($sformatf(
                 "write column %0d chunk %0d, expected %0d %0d",
                 wr_col,
                 wr_chunk,
                 entry.col,
                 entry.chunk
                 ));
        end
        if (chunk_differs(wr_data, entry.data)) begin
          report({"write data, got/expected:", chunk_text(wr_data, entry.data)});
        end
      end
    end
    if (piv_valid) begin
      take(piv_expected, ChunkLatency, "pivot", entry, found);
      if (found) begin
        checked_piv++;
        if (piv_chunk !== entry.chunk || piv_last !== entry.last || piv_norm !== entry.norm) begin
          report($sformatf(
                 "pivot chunk %0d last %0d norm %0d, expected %0d %0d %0d",
                 piv_chunk,
                 piv_last,
                 piv_norm,
                 entry.chunk,
                 entry.last,
                 entry.norm
                 ));
        end
        if (chunk_differs(piv_data, entry.data)) begin
          report({"pivot data, got/expected:", chunk_text(piv_data, entry.data)});
        end
      end
    end
    if (dot_valid) begin
      take(dot_expected, DotLatency, "dot", entry, found);
      if (found) begin
        checked_dot++;
        if (dot_col !== entry.col) begin
          report($sformatf("dot column %0d, expected %0d", dot_col, entry.col));
        end
        if (int'(dot_r.re) !== entry.data[0] || int'(dot_r.im) !== entry.data[1]) begin
          report($sformatf(
                 "dot r (%0d, %0d), expected (%0d, %0d)",
                 int'(dot_r.re),
                 int'(dot_r.im),
                 entry.data[0],
                 entry.data[1]
                 ));
        end
      end
    end
  endtask

  // An op is a copy, an update of the pivot column or another, or the next chunk of the open dot
  // column, whose five chunks go in order with other ops and gaps between them.
  task automatic choose_op();
    op = spt_qrd_op_t'($bits(spt_qrd_op_t)'($urandom()));
    op.pivot = 1'b0;
    if (dot_open && $urandom_range(9) < 6 || !dot_open && $urandom_range(9) < 3) begin
      if (!dot_open) begin
        dot_open       = 1'b1;
        dot_next_chunk = '0;
        dot_column     = ColumnW'($urandom());
        dot_draw       = pick_draw();
      end
      op.op          = OpDot;
      op.col         = dot_column;
      op.chunk       = dot_next_chunk;
      op.last        = dot_next_chunk == ChunkW'(Chunks - 1);
      dot_next_chunk = dot_next_chunk + ChunkW'(1);
      dot_open       = !op.last;
    end else begin
      op.op    = ($urandom_range(9) < 2) ? OpCopy : OpUpdate;
      op.pivot = op.op == OpUpdate && $urandom_range(9) < 3;
      op.chunk = ChunkW'($urandom_range(Chunks - 1));
      op.last  = op.chunk == ChunkW'(Chunks - 1);
    end
  endtask

  // half of the draws stay clear of saturation
  function automatic draw_e pick_draw();
    return ($urandom_range(1) != 0) ? DrawTypical : draw_e'($urandom_range(DrawCount - 1));
  endfunction

  task automatic step(input logic valid, input logic reset_n = 1'b1);
    @(negedge clk);
    cycle++;
    if (checking) check_outputs();
    checking = checking || !reset_n;
    rst_n = reset_n;
    op_valid = valid;
    op = spt_qrd_op_t'($bits(spt_qrd_op_t)'($urandom()));
    if (valid && reset_n) begin
      choose_op();
      draw_operands(op.op == OpDot ? dot_draw : pick_draw());
      predict();
    end else begin
      draw_operands(DrawUniform);
    end
  endtask

  initial begin
    int   seed;
    int   count;
    logic reset_done;
    errors = 0;
    checked_wr = 0;
    checked_piv = 0;
    checked_dot = 0;
    saturated_updates = 0;
    saturated_dots = 0;
    issued = '{default: 0};
    cycle = 0;
    dot_open = 1'b0;
    dot_next_chunk = '0;
    dot_column = '0;
    dot_sum_re = 0;
    dot_sum_im = 0;
    reset_done = 1'b0;
    checking = 1'b0;
    dot_draw = DrawTypical;
    done_o = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 131 + LaneCount));

    repeat (4) step(1'b1, 1'b0);
    count = 0;
    while (count < Ops) begin
      if ($urandom_range(3) != 0) begin
        step(1'b1);
        count++;
      end else begin
        step(1'b0);
      end

      // Reset in mid-traffic drops the ops in flight and the open dot column. The ops offered
      // during it must not be taken, and the one offered as it ends must be.
      if (count >= Ops / 2 && !reset_done) begin
        reset_done = 1'b1;
        for (int beat = 0; beat < 3; beat++) begin
          step(1'b1, 1'b0);
          wr_expected.delete();
          piv_expected.delete();
          dot_expected.delete();
          dot_open = 1'b0;
        end
        step(1'b1);
        count++;
      end
    end
    repeat (16) step(1'b0);

    if (wr_expected.size() + piv_expected.size() + dot_expected.size() != 0) begin
      report($sformatf(
             "%0d writes, %0d pivot chunks and %0d dots never came out",
             wr_expected.size(),
             piv_expected.size(),
             dot_expected.size()
             ));
    end
    if (checked_wr == 0 || checked_piv == 0 || checked_dot == 0) report("a port was never checked");
    if (saturated_updates == 0 || saturated_dots == 0) report("no update or no dot saturated");
    $display(
        "lanes %0d: %0d dots, %0d updates, %0d copies, %0d pivot updates issued; %0d writes, %0d pivot chunks, %0d dot results checked; %0d updates and %0d dots saturated",
        LaneCount, issued[0], issued[1], issued[2], issued[4], checked_wr, checked_piv,
        checked_dot, saturated_updates, saturated_dots);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule

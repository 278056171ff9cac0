module tb_spt_qrd_pivot_run
  import spt_pkg::*;
  import spt_qrd_pkg::*;
#(
    parameter int unsigned LaneCount = Lanes,
    parameter int unsigned Passes    = 400
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  import "DPI-C" function void spt_qrd_pivot_q(
    input int lanes,
    input int a[32],
    input int inv,
    input int shift,
    output int q[32]
  );
  import "DPI-C" function void spt_qrd_pivot_norm(
    input int lanes,
    input int a[32],
    inout longint norm
  );

  localparam int unsigned QRows = Chunks * LaneCount;
  localparam int unsigned ColumnRows = (QRows < NumPorts) ? QRows : NumPorts;
  localparam int MaxReported = 10;
  localparam int EntryMax = 2 ** (QrdEntryW - 1) - 1;
  localparam int EntryMin = -(2 ** (QrdEntryW - 1));
  // stages of the q write and the norm
  localparam longint QLatency = 4;
  localparam longint NormLatency = 5;

  typedef enum int {
    DrawUniform,
    DrawExtreme,
    DrawCoherent,
    DrawTypical,
    DrawCount
  } draw_e;

  typedef struct {
    longint cycle;
    logic [ChunkW-1:0] chunk;
    int q[32];
  } q_write_t;

  typedef struct {
    longint cycle;
    longint norm;
  } norm_t;

  logic rst_n;
  logic piv_valid;
  logic piv_norm;
  logic [ChunkW-1:0] piv_chunk;
  logic piv_last;
  spt_qrd_entry_t [LaneCount-1:0] piv_data;
  logic qpass_valid;
  logic [ChunkW-1:0] qpass_chunk;
  logic [InvW-1:0] qpass_inv;
  logic [ShiftW-1:0] qpass_shift;
  logic [ChunkW-1:0] q_rd_chunk;
  spt_cplx16_t [LaneCount-1:0] q_rd_data;
  logic norm_valid;
  logic [NormW-1:0] norm;
  logic qcol_valid;
  spt_cplx16_t [ColumnRows-1:0] qcol_data;

  spt_qrd_pivot #(
      .LaneCount(LaneCount)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .piv_valid_i  (piv_valid),
      .piv_norm_i   (piv_norm),
      .piv_chunk_i  (piv_chunk),
      .piv_last_i   (piv_last),
      .piv_data_i   (piv_data),
      .qpass_valid_i(qpass_valid),
      .qpass_chunk_i(qpass_chunk),
      .qpass_inv_i  (qpass_inv),
      .qpass_shift_i(qpass_shift),
      .q_rd_chunk_i (q_rd_chunk),
      .q_rd_data_o  (q_rd_data),
      .norm_valid_o (norm_valid),
      .norm_o       (norm),
      .qcol_valid_o (qcol_valid),
      .qcol_data_o  (qcol_data)
  );

  // model state: the pivot column, the q rows and what is known of both since the last reset
  int pivot_model[Chunks][32];
  logic [Chunks-1:0] pivot_known;
  int q_model[QRows][2];
  logic [QRows-1:0] q_known;
  q_write_t q_pending[$];
  longint qcol_due[$];
  norm_t norm_due[$];
  longint norm_sum;

  // the q pass and the norm run in progress
  logic pass_open;
  logic [ChunkW-1:0] pass_next_chunk;
  int pass_inv;
  int pass_shift;
  logic norm_open;
  logic [ChunkW-1:0] norm_next_chunk;
  draw_e norm_draw;
  logic norm_forced;

  int errors;
  int passes;
  int norm_runs;
  int copies;
  int checked_qcol;
  int checked_norm;
  int checked_reads;
  int saturated_q;
  longint cycle;
  logic checking;

  function automatic int entry_extreme();
    case ($urandom_range(
        5
    ))
      0: return EntryMin;
      1: return EntryMin + 1;
      2: return -1;
      3: return 0;
      4: return 1;
      default: return EntryMax;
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

  function automatic draw_e pick_draw();
    return ($urandom_range(1) != 0) ? DrawTypical : draw_e'($urandom_range(DrawCount - 1));
  endfunction

  // The sequencer gives shift = bitlen(r) + 2 with r below 2^27 and inv = floor(2^(t+17) / r),
  // which lies in (2^17, 2^18]. The first draw suits the typical entries of about 2^20, and the
  // others cover the whole port range.
  task automatic draw_pass_scale();
    case ($urandom_range(
        3
    ))
      0: begin
        pass_shift = 22 + $urandom_range(4);
        pass_inv   = (1 << 17) + 1 + $urandom_range((1 << 17) - 1);
      end
      1: begin
        pass_shift = ($urandom_range(1) != 0) ? 3 : 29;
        pass_inv   = ($urandom_range(1) != 0) ? (1 << 18) : (1 << 17) + 1;
      end
      2: begin
        pass_shift = 1 + $urandom_range(30);
        pass_inv   = $urandom_range((1 << InvW) - 1);
      end
      default: begin
        pass_shift = 1 + $urandom_range(30);
        pass_inv   = ($urandom_range(1) != 0) ? (1 << InvW) - 1 : $urandom_range(1);
      end
    endcase
  endtask

  task automatic draw_data(input draw_e draw, output int a[32]);
    logic [1:0] signs;
    signs = 2'($urandom());
    for (int index = 0; index < 32; index++) a[index] = 0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      a[2*lane] = draw_entry(draw, signs[0]);
      a[2*lane+1] = draw_entry(draw, signs[1]);
      piv_data[lane].re = QrdEntryW'(a[2*lane]);
      piv_data[lane].im = QrdEntryW'(a[2*lane+1]);
    end
  endtask

  task automatic report(input string text);
    errors++;
    if (errors <= MaxReported) $display("ERROR lanes=%0d cycle %0d: %s", LaneCount, cycle, text);
  endtask

  task automatic land_q_writes();
    q_write_t write;
    while (q_pending.size() != 0 && q_pending[0].cycle == cycle) begin
      write = q_pending.pop_front();
      for (int lane = 0; lane < LaneCount; lane++) begin
        q_model[32'(write.chunk)*LaneCount+lane][0] = write.q[2*lane];
        q_model[32'(write.chunk)*LaneCount+lane][1] = write.q[2*lane+1];
        q_known[32'(write.chunk)*LaneCount+lane] = 1'b1;
      end
    end
  endtask

  function automatic logic q_differs(spt_cplx16_t value, int row);
    return int'(value.re) !== q_model[row][0] || int'(value.im) !== q_model[row][1];
  endfunction

  task automatic check_outputs();
    norm_t expected_norm;
    logic  qcol_expected;

    qcol_expected = qcol_due.size() != 0 && qcol_due[0] == cycle;
    if (qcol_expected) void'(qcol_due.pop_front());
    if (qcol_valid !== qcol_expected) begin
      report($sformatf("q column valid %0b, expected %0b", qcol_valid, qcol_expected));
    end else if (qcol_valid) begin
      checked_qcol++;
      for (int row = 0; row < ColumnRows; row++) begin
        if (!q_known[row]) begin
          report($sformatf("q column with row %0d never written", row));
        end else if (q_differs(qcol_data[row], row)) begin
          report($sformatf(
                 "q column row %0d (%0d, %0d), expected (%0d, %0d)",
                 row,
                 int'(qcol_data[row].re),
                 int'(qcol_data[row].im),
                 q_model[row][0],
                 q_model[row][1]
                 ));
        end
      end
    end

    for (int lane = 0; lane < LaneCount; lane++) begin
      int row;
      row = 32'(q_rd_chunk) * LaneCount + lane;
      if (q_known[row]) begin
        checked_reads++;
        if (q_differs(q_rd_data[lane], row)) begin
          report($sformatf(
                 "q read row %0d (%0d, %0d), expected (%0d, %0d)",
                 row,
                 int'(q_rd_data[lane].re),
                 int'(q_rd_data[lane].im),
                 q_model[row][0],
                 q_model[row][1]
                 ));
        end
      end
    end

    if (norm_due.size() != 0 && norm_due[0].cycle == cycle) begin
      expected_norm = norm_due.pop_front();
      if (!norm_valid) begin
        report("norm missing");
      end else begin
        checked_norm++;
        if (longint'(norm) != expected_norm.norm) begin
          report($sformatf("norm %0d, expected %0d", norm, expected_norm.norm));
        end
      end
    end else if (norm_valid) begin
      report("norm with nothing expected");
    end
  endtask

  // Each cycle may issue a q pass chunk, and either a norm chunk of the pivot update or a copy
  // chunk. A norm chunk never meets a q pass chunk, because both use the pivot unit's operand
  // registers, and a copy never writes the chunk that the pass reads in the same cycle.
  task automatic drive();
    int a[32];
    int q[32];
    q_write_t write;
    norm_t expected_norm;
    logic pass_now;

    pass_now = 1'b0;
    if (pass_open && $urandom_range(9) < 7) begin
      pass_now = 1'b1;
    end else if (!pass_open && &pivot_known && $urandom_range(9) < 2) begin
      pass_open = 1'b1;
      pass_next_chunk = '0;
      draw_pass_scale();
      pass_now = 1'b1;
      passes++;
    end
    if (pass_now) begin
      qpass_valid = 1'b1;
      qpass_chunk = pass_next_chunk;
      qpass_inv   = InvW'(pass_inv);
      qpass_shift = ShiftW'(pass_shift);
      spt_qrd_pivot_q(LaneCount, pivot_model[pass_next_chunk], pass_inv, pass_shift, q);
      for (int index = 0; index < 2 * LaneCount; index++) begin
        if (q[index] == 32767 || q[index] == -32768) begin
          saturated_q++;
          break;
        end
      end
      write.cycle = cycle + QLatency;
      write.chunk = pass_next_chunk;
      write.q = q;
      q_pending.push_back(write);
      if (pass_next_chunk == ChunkW'(Chunks - 1)) begin
        qcol_due.push_back(cycle + QLatency);
        pass_open = 1'b0;
      end
      pass_next_chunk = pass_next_chunk + ChunkW'(1);
    end

    if (!pass_now && (norm_forced || (norm_open ? $urandom_range(
            9
        ) < 6 : $urandom_range(
            9
        ) < 1))) begin
      norm_forced = 1'b0;
      if (!norm_open) begin
        norm_open = 1'b1;
        norm_next_chunk = '0;
        norm_draw = pick_draw();
        norm_sum = 0;
        norm_runs++;
      end
      piv_valid = 1'b1;
      piv_norm  = 1'b1;
      piv_chunk = norm_next_chunk;
      piv_last  = norm_next_chunk == ChunkW'(Chunks - 1);
      draw_data(norm_draw, a);
      spt_qrd_pivot_norm(LaneCount, a, norm_sum);
      if (piv_last) begin
        expected_norm.cycle = cycle + NormLatency;
        expected_norm.norm  = norm_sum;
        norm_due.push_back(expected_norm);
        norm_open = 1'b0;
      end
      norm_next_chunk = norm_next_chunk + ChunkW'(1);
    end else if ($urandom_range(9) < 3) begin
      piv_valid = 1'b1;
      piv_norm  = 1'b0;
      piv_chunk = ChunkW'($urandom_range(Chunks - 1));
      if (pass_now && piv_chunk == qpass_chunk) begin
        piv_chunk = (piv_chunk == ChunkW'(Chunks - 1)) ? '0 : piv_chunk + ChunkW'(1);
      end
      piv_last = piv_chunk == ChunkW'(Chunks - 1);
      draw_data(pick_draw(), a);
      copies++;
    end
    if (piv_valid) begin
      pivot_model[piv_chunk] = a;
      pivot_known[piv_chunk] = 1'b1;
    end
  endtask

  task automatic randomize_inputs();
    int a[32];
    piv_valid = 1'b0;
    piv_norm  = 1'($urandom());
    piv_chunk = ChunkW'($urandom_range(Chunks - 1));
    piv_last  = 1'($urandom());
    draw_data(DrawUniform, a);
    qpass_valid = 1'b0;
    qpass_chunk = ChunkW'($urandom_range(Chunks - 1));
    qpass_inv   = InvW'($urandom());
    qpass_shift = ShiftW'($urandom());
    q_rd_chunk  = ChunkW'($urandom_range(Chunks - 1));
  endtask

  // Reset drops the q writes, columns and norms in flight and the open pass and norm run. Only the
  // q pass is offered during it, because the pivot column register takes writes without a reset.
  task automatic step(input logic reset_n = 1'b1, input logic issue = 1'b1);
    @(negedge clk);
    cycle++;
    land_q_writes();
    if (checking) check_outputs();
    checking = checking || !reset_n;
    rst_n = reset_n;
    randomize_inputs();
    if (reset_n) begin
      if (issue) drive();
    end else begin
      qpass_valid = 1'($urandom());
      q_pending.delete();
      qcol_due.delete();
      norm_due.delete();
      q_known = '0;
      pivot_known = '0;
      pass_open = 1'b0;
      norm_open = 1'b0;
    end
  endtask

  initial begin
    int   seed;
    logic reset_done;
    errors = 0;
    passes = 0;
    norm_runs = 0;
    copies = 0;
    checked_qcol = 0;
    checked_norm = 0;
    checked_reads = 0;
    saturated_q = 0;
    cycle = 0;
    checking = 1'b0;
    reset_done = 1'b0;
    pivot_known = '0;
    q_known = '0;
    pass_open = 1'b0;
    pass_next_chunk = '0;
    pass_inv = 0;
    pass_shift = 0;
    norm_open = 1'b0;
    norm_next_chunk = '0;
    norm_draw = DrawTypical;
    norm_forced = 1'b0;
    norm_sum = 0;
    done_o = 1'b0;
    errors_o = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 131 + LaneCount));

    repeat (4) step(1'b0);
    while (passes < Passes) begin
      step();
      if (passes >= Passes / 2 && !reset_done) begin
        reset_done = 1'b1;
        repeat (3) step(1'b0);
        norm_forced = 1'b1;
        step();
      end
    end
    repeat (16) step(1'b1, 1'b0);

    if (q_pending.size() + qcol_due.size() + norm_due.size() != 0) begin
      report("q writes, columns or norms still expected at the end");
    end
    if (checked_qcol == 0 || checked_norm == 0 || checked_reads == 0 || saturated_q == 0) begin
      report("no q column, norm, q read or saturated q was checked");
    end
    $display(
        "lanes %0d: %0d q passes, %0d norm runs, %0d copies; %0d q columns, %0d norms, %0d q read rows checked; %0d q chunks saturated",
        LaneCount, passes, norm_runs, copies, checked_qcol, checked_norm, checked_reads,
        saturated_q);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule

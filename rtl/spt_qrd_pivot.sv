module spt_qrd_pivot
  import spt_pkg::*;
  import spt_qrd_pkg::*;
#(
    parameter int unsigned LaneCount = Lanes,
    localparam int unsigned QRows = Chunks * LaneCount,
    localparam int unsigned ColumnRows = (QRows < NumPorts) ? QRows : NumPorts
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            piv_valid_i,
    input  logic                            piv_norm_i,
    input  logic           [    ChunkW-1:0] piv_chunk_i,
    input  logic                            piv_last_i,
    input  spt_qrd_entry_t [ LaneCount-1:0] piv_data_i,
    input  logic                            qpass_valid_i,
    input  logic           [    ChunkW-1:0] qpass_chunk_i,
    input  logic           [      InvW-1:0] qpass_inv_i,
    input  logic           [    ShiftW-1:0] qpass_shift_i,
    input  logic           [    ChunkW-1:0] q_rd_chunk_i,
    output spt_cplx16_t    [ LaneCount-1:0] q_rd_data_o,
    output logic                            norm_valid_o,
    output logic           [     NormW-1:0] norm_o,
    output logic                            qcol_valid_o,
    output spt_cplx16_t    [ColumnRows-1:0] qcol_data_o
);

  localparam int unsigned OperandW = QrdEntryW;
  localparam int unsigned ProdW = 2 * OperandW;
  localparam int unsigned Terms = 2 * LaneCount;
  localparam int unsigned Groups = 8;
  localparam int unsigned TermsPerGroup = (Terms + Groups - 1) / Groups;
  localparam int unsigned GroupW = ProdW + $clog2(TermsPerGroup);
  localparam int unsigned HalfW = GroupW + 2;
  localparam int unsigned HalfQW = QW + 1;

  typedef logic signed [OperandW-1:0] operand_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef spt_qrd_entry_t [LaneCount-1:0] chunk_t;

  // the last groups hold fewer terms, or none, when the lane count is not a multiple of four
  function automatic int unsigned group_end(input int unsigned group);
    if (Terms >= TermsPerGroup * (group + 1)) begin
      group_end = TermsPerGroup * (group + 1);
    end else if (Terms > TermsPerGroup * group) begin
      group_end = Terms;
    end else begin
      group_end = TermsPerGroup * group;
    end
  endfunction

  // pivot column, written by the pivot update or copy
  chunk_t piv_q[Chunks];

  always_ff @(posedge clk) begin
    if (piv_valid_i) begin
      piv_q[piv_chunk_i] <= piv_data_i;
    end
  end

  // p1 operands: the pivot entries and the reciprocal for q, or the entries twice for the norm.
  // The operand and product registers load every cycle, and x and y take separate selects, so
  // that no single enable or select drives all of them.
  logic                  norm_in;
  operand_t              x_p1     [Terms];
  operand_t              y_p1     [Terms];
  logic                  norm_p1;
  logic                  qpass_p1;
  logic                  last_p1;
  logic     [ChunkW-1:0] chunk_p1;
  logic     [ShiftW-1:0] shift_p1;

  assign norm_in = piv_valid_i && piv_norm_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_p1  <= 1'b0;
      qpass_p1 <= 1'b0;
    end else begin
      norm_p1  <= norm_in;
      qpass_p1 <= qpass_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_in || qpass_valid_i) begin
      last_p1  <= piv_last_i;
      chunk_p1 <= qpass_chunk_i;
      shift_p1 <= qpass_shift_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (qpass_valid_i) begin
        x_p1[2*lane]   <= piv_q[qpass_chunk_i][lane].re;
        x_p1[2*lane+1] <= piv_q[qpass_chunk_i][lane].im;
      end else begin
        x_p1[2*lane]   <= piv_data_i[lane].re;
        x_p1[2*lane+1] <= piv_data_i[lane].im;
      end
      if (norm_in) begin
        y_p1[2*lane]   <= piv_data_i[lane].re;
        y_p1[2*lane+1] <= piv_data_i[lane].im;
      end else begin
        y_p1[2*lane]   <= OperandW'(signed'({1'b0, qpass_inv_i}));
        y_p1[2*lane+1] <= OperandW'(signed'({1'b0, qpass_inv_i}));
      end
    end
  end

  // p2 products in two halves, split at bit 12 of y: squares for the norm, a * inv for q
  localparam int unsigned SplitW = 12;
  localparam int unsigned LowW = OperandW + SplitW + 1;
  localparam int unsigned HighW = ProdW - SplitW;

  typedef logic signed [LowW-1:0] low_t;
  typedef logic signed [HighW-1:0] high_t;

  logic               norm_s2;
  logic               qpass_s2;
  logic               last_s2;
  logic  [ChunkW-1:0] chunk_s2;
  logic  [ShiftW-1:0] shift_s2;
  low_t               low_s2   [Terms];
  high_t              high_s2  [Terms];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_s2  <= 1'b0;
      qpass_s2 <= 1'b0;
    end else begin
      norm_s2  <= norm_p1;
      qpass_s2 <= qpass_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_p1 || qpass_p1) begin
      last_s2  <= last_p1;
      chunk_s2 <= chunk_p1;
      shift_s2 <= shift_p1;
    end
  end

  always_ff @(posedge clk) begin
    for (int term = 0; term < Terms; term++) begin
      logic signed [SplitW:0] y_low;
      logic signed [OperandW-SplitW-1:0] y_high;
      y_low  = signed'({1'b0, y_p1[term][SplitW-1:0]});
      y_high = y_p1[term][OperandW-1:SplitW];
      low_s2[term]  <= LowW'(x_p1[term]) * LowW'(y_low);
      high_s2[term] <= HighW'(x_p1[term]) * HighW'(y_high);
    end
  end

  // p3 q products, or norm group sums of the halves
  prod_t              prod     [ Terms];
  logic  [GroupW-1:0] group_sum[Groups];

  always_comb begin
    for (int term = 0; term < Terms; term++) begin
      prod[term] = ProdW'(low_s2[term]) + (ProdW'(high_s2[term]) <<< SplitW);
    end
    for (int group = 0; group < Groups; group++) begin
      group_sum[group] = '0;
      for (int term = TermsPerGroup * group; term < group_end(group); term++) begin
        group_sum[group] += GroupW'(low_s2[term]) + (GroupW'(high_s2[term]) <<< SplitW);
      end
    end
  end

  logic               qpass_s3;
  logic  [ChunkW-1:0] chunk_s3;
  logic  [ShiftW-1:0] shift_s3;
  prod_t              prod_s3  [Terms];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpass_s3 <= 1'b0;
    end else begin
      qpass_s3 <= qpass_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (qpass_s2) begin
      chunk_s3 <= chunk_s2;
      shift_s3 <= shift_s2;
      prod_s3  <= prod;
    end
  end

  // p4 q rounding
  // The product is shifted by one bit less than the q shift, and the rounding half is then a one
  // added at bit 0. The value is clamped before that add, so that the add is only QW + 1 bits wide.
  logic signed [    QW-1:0] q_value   [Terms];
  logic        [ShiftW-1:0] pre_shift;

  assign pre_shift = shift_s3 - ShiftW'(1);

  always_comb begin
    for (int term = 0; term < Terms; term++) begin
      prod_t shifted;
      shifted = prod_s3[term] >>> pre_shift;
      if (shifted >= prod_t'(2 ** QW - 1)) begin
        q_value[term] = {1'b0, {(QW - 1) {1'b1}}};
      end else if (shifted <= -prod_t'(2 ** QW + 2)) begin
        q_value[term] = {1'b1, {(QW - 1) {1'b0}}};
      end else begin
        q_value[term] = QW'((HalfQW'(shifted) + HalfQW'(1)) >>> 1);
      end
    end
  end

  // q register, rows 72 to 79 stay zero because their pivot rows are zero
  spt_cplx16_t q_q             [QRows];
  logic        qcol_pending_s4;

  always_ff @(posedge clk) begin
    if (qpass_s3) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        q_q[32'(chunk_s3)*LaneCount+lane].re <= q_value[2*lane];
        q_q[32'(chunk_s3)*LaneCount+lane].im <= q_value[2*lane+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qcol_pending_s4 <= 1'b0;
    end else begin
      qcol_pending_s4 <= qpass_s3 && chunk_s3 == ChunkW'(Chunks - 1);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      q_rd_data_o[lane] = q_q[32'(q_rd_chunk_i)*LaneCount+lane];
    end
    for (int row = 0; row < ColumnRows; row++) begin
      qcol_data_o[row] = q_q[row];
    end
  end

  assign qcol_valid_o = qcol_pending_s4;

  // p3 group sums, p4 half sums, p5 norm accumulation
  logic              norm_s3;
  logic              last_s3;
  logic [GroupW-1:0] group_s3     [Groups];
  logic              norm_s4;
  logic              last_s4;
  logic [ HalfW-1:0] half_s4      [     2];
  logic [ NormW-1:0] norm_acc_q;
  logic              first_q;
  logic              norm_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_s3 <= 1'b0;
      norm_s4 <= 1'b0;
    end else begin
      norm_s3 <= norm_s2;
      norm_s4 <= norm_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_s2) begin
      last_s3  <= last_s2;
      group_s3 <= group_sum;
    end
    if (norm_s3) begin
      last_s4 <= last_s3;
      for (int half = 0; half < 2; half++) begin
        half_s4[half] <= (HalfW'(group_s3[4*half]) + HalfW'(group_s3[4*half+1])) +
            (HalfW'(group_s3[4*half+2]) + HalfW'(group_s3[4*half+3]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q      <= 1'b1;
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= norm_s4 && last_s4;
      if (norm_s4) begin
        first_q <= last_s4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_s4) begin
      norm_acc_q <= (first_q ? '0 : norm_acc_q) + (NormW'(half_s4[0]) + NormW'(half_s4[1]));
    end
  end

  assign norm_valid_o = norm_valid_q;
  assign norm_o       = norm_acc_q;

endmodule

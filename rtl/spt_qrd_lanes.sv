module spt_qrd_lanes
  import spt_pkg::*;
  import spt_qrd_pkg::*;
#(
    parameter int unsigned LaneCount = Lanes
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           op_valid_i,
    input  spt_qrd_op_t                    op_i,
    input  spt_cplx24_t                    op_r_i,
    input  spt_qrd_entry_t [LaneCount-1:0] ram_rdata_i,
    input  spt_cplx16_t    [LaneCount-1:0] q_chunk_i,
    output logic                           wr_en_o,
    output logic           [  ColumnW-1:0] wr_col_o,
    output logic           [   ChunkW-1:0] wr_chunk_o,
    output spt_qrd_entry_t [LaneCount-1:0] wr_data_o,
    output logic                           piv_valid_o,
    output logic                           piv_norm_o,
    output logic           [   ChunkW-1:0] piv_chunk_o,
    output logic                           piv_last_o,
    output spt_qrd_entry_t [LaneCount-1:0] piv_data_o,
    output logic                           dot_valid_o,
    output logic           [  ColumnW-1:0] dot_col_o,
    output spt_cplx24_t                    dot_r_o
);

  localparam int unsigned OperandW = QrdEntryW + 1;
  localparam int unsigned ProdW = QrdEntryW + SampleW;
  localparam int unsigned LaneSumW = ProdW + 1;
  localparam int unsigned Groups = 4;
  localparam int unsigned LanesPerGroup = (LaneCount + Groups - 1) / Groups;
  localparam int unsigned GroupSumW = LaneSumW + $clog2(LanesPerGroup);
  localparam int unsigned ShiftedW = LaneSumW - 15;

  typedef logic signed [LaneSumW-1:0] lane_sum_t;
  typedef logic signed [GroupSumW-1:0] group_sum_t;
  typedef spt_qrd_entry_t [LaneCount-1:0] chunk_t;
  typedef spt_cplx16_t [LaneCount-1:0] qchunk_t;

  // the last groups hold fewer lanes, or none, when the lane count is not a multiple of four
  function automatic int unsigned group_lanes(input int unsigned group);
    if (LaneCount >= LanesPerGroup * (group + 1)) begin
      group_lanes = LanesPerGroup;
    end else if (LaneCount > LanesPerGroup * group) begin
      group_lanes = LaneCount - LanesPerGroup * group;
    end else begin
      group_lanes = 0;
    end
  endfunction

  function automatic int unsigned group_end(input int unsigned group);
    group_end = LanesPerGroup * group + group_lanes(group);
  endfunction

  function automatic logic signed [QrdEntryW-1:0] sat_entry(
      input logic signed [QrdEntryW+2:0] value);
    if (value > (QrdEntryW + 3)'(signed'(2 ** (QrdEntryW - 1) - 1))) begin
      sat_entry = {1'b0, {(QrdEntryW - 1) {1'b1}}};
    end else if (value < -(QrdEntryW + 3)'(signed'(2 ** (QrdEntryW - 1)))) begin
      sat_entry = {1'b1, {(QrdEntryW - 1) {1'b0}}};
    end else begin
      sat_entry = value[QrdEntryW-1:0];
    end
  endfunction

  function automatic logic signed [RW-1:0] sat_r(input logic signed [DotW-16:0] value);
    if (value > (DotW - 15)'(signed'(2 ** (RW - 1) - 1))) begin
      sat_r = {1'b0, {(RW - 1) {1'b1}}};
    end else if (value < -(DotW - 15)'(signed'(2 ** (RW - 1)))) begin
      sat_r = {1'b1, {(RW - 1) {1'b0}}};
    end else begin
      sat_r = value[RW-1:0];
    end
  endfunction

  // s1 operands: a dot takes a, an update conj(r), selected ahead of the register
  logic                        valid_s1;
  spt_qrd_op_t                 op_s1;
  chunk_t                      a_s1;
  qchunk_t                     q_s1;
  logic signed [QrdEntryW-1:0] x_re_s1   [LaneCount];
  logic signed [ OperandW-1:0] x_im_s1   [LaneCount];
  logic signed [ OperandW-1:0] r_conj_im;

  assign r_conj_im = -OperandW'(op_r_i.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_i) begin
      op_s1 <= op_i;
      a_s1  <= ram_rdata_i;
      q_s1  <= q_chunk_i;
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (op_i.op == OpUpdate) begin
          x_re_s1[lane] <= op_r_i.re;
          x_im_s1[lane] <= r_conj_im;
        end else begin
          x_re_s1[lane] <= ram_rdata_i[lane].re;
          x_im_s1[lane] <= OperandW'(ram_rdata_i[lane].im);
        end
      end
    end
  end

  // s2 the four products of x conj(q), each in two halves split at bit 8 of q, so that no
  // carry-propagate sum follows a full product in one stage. A dot gets conj(q) a, an update
  // conj(r q).
  localparam int unsigned PartW = QrdEntryW + 10;
  localparam int unsigned Parts = 8;

  typedef logic signed [PartW-1:0] part_t;

  // half products of a lane: x.re q.re, x.im q.im, x.im q.re and x.re q.im, low half first
  typedef enum int unsigned {
    ReReLow,
    ReReHigh,
    ImImLow,
    ImImHigh,
    ImReLow,
    ImReHigh,
    ReImLow,
    ReImHigh
  } part_e;

  logic        valid_s2;
  spt_qrd_op_t op_s2;
  chunk_t      a_s2;
  part_t       part_s2  [LaneCount][Parts];
  part_t       part     [LaneCount][Parts];

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic signed [8:0] q_re_low;
      logic signed [8:0] q_im_low;
      logic signed [7:0] q_re_high;
      logic signed [7:0] q_im_high;
      q_re_low = signed'({1'b0, q_s1[lane].re[7:0]});
      q_im_low = signed'({1'b0, q_s1[lane].im[7:0]});
      q_re_high = q_s1[lane].re[15:8];
      q_im_high = q_s1[lane].im[15:8];
      part[lane][ReReLow] = PartW'(x_re_s1[lane]) * PartW'(q_re_low);
      part[lane][ReReHigh] = PartW'(x_re_s1[lane]) * PartW'(q_re_high);
      part[lane][ImImLow] = PartW'(x_im_s1[lane]) * PartW'(q_im_low);
      part[lane][ImImHigh] = PartW'(x_im_s1[lane]) * PartW'(q_im_high);
      part[lane][ImReLow] = PartW'(x_im_s1[lane]) * PartW'(q_re_low);
      part[lane][ImReHigh] = PartW'(x_im_s1[lane]) * PartW'(q_re_high);
      part[lane][ReImLow] = PartW'(x_re_s1[lane]) * PartW'(q_im_low);
      part[lane][ReImHigh] = PartW'(x_re_s1[lane]) * PartW'(q_im_high);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2   <= op_s1;
      a_s2    <= a_s1;
      part_s2 <= part;
    end
  end

  // s3 lane sums plus a rounding constant, the same for both operations so that no select reaches
  // the sums. The imaginary part of an update carries 2^14 - 1 so that its shift is the negated
  // shift of the true term. The dot group sums are taken from the halves directly.
  localparam lane_sum_t RoundRe = lane_sum_t'(2 ** 14);
  localparam lane_sum_t RoundIm = lane_sum_t'(2 ** 14 - 1);

  // each sum is written as one chain from its constant, so that synthesis forms one carry-save
  // tree per sum and shares no partial sum between a lane and its group
  function automatic lane_sum_t lane_real(input part_t parts[Parts]);
    lane_real = RoundRe + LaneSumW'(parts[ReReLow]) + (LaneSumW'(parts[ReReHigh]) <<< 8) +
        LaneSumW'(parts[ImImLow]) + (LaneSumW'(parts[ImImHigh]) <<< 8);
  endfunction

  function automatic lane_sum_t lane_imag(input part_t parts[Parts]);
    lane_imag = RoundIm + LaneSumW'(parts[ImReLow]) + (LaneSumW'(parts[ImReHigh]) <<< 8) -
        LaneSumW'(parts[ReImLow]) - (LaneSumW'(parts[ReImHigh]) <<< 8);
  endfunction

  logic        valid_s3;
  spt_qrd_op_t op_s3;
  chunk_t      a_s3;
  lane_sum_t   term_re_s3 [LaneCount];
  lane_sum_t   term_im_s3 [LaneCount];
  group_sum_t  group_re_s3[   Groups];
  group_sum_t  group_im_s3[   Groups];
  lane_sum_t   lane_re    [LaneCount];
  lane_sum_t   lane_im    [LaneCount];
  group_sum_t  group_re   [   Groups];
  group_sum_t  group_im   [   Groups];

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lane_re[lane] = lane_real(part_s2[lane]);
      lane_im[lane] = lane_imag(part_s2[lane]);
    end
    for (int group = 0; group < Groups; group++) begin
      group_re[group] = group_sum_t'(group_lanes(group) * 2 ** 14);
      group_im[group] = group_sum_t'(group_lanes(group) * (2 ** 14 - 1));
      for (int lane = LanesPerGroup * group; lane < group_end(group); lane++) begin
        group_re[group] = group_re[group] + GroupSumW'(part_s2[lane][ReReLow]) +
            (GroupSumW'(part_s2[lane][ReReHigh]) <<< 8) + GroupSumW'(part_s2[lane][ImImLow]) +
            (GroupSumW'(part_s2[lane][ImImHigh]) <<< 8);
        group_im[group] = group_im[group] + GroupSumW'(part_s2[lane][ImReLow]) +
            (GroupSumW'(part_s2[lane][ImReHigh]) <<< 8) - GroupSumW'(part_s2[lane][ReImLow]) -
            (GroupSumW'(part_s2[lane][ReImHigh]) <<< 8);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      op_s3       <= op_s2;
      a_s3        <= a_s2;
      group_re_s3 <= group_re;
      group_im_s3 <= group_im;
      term_re_s3  <= lane_re;
      term_im_s3  <= lane_im;
    end
  end

  // s4 update result, or the dot sum of the chunk
  logic                      wr_valid_s4;
  logic                      piv_valid_s4;
  logic                      dot_s4;
  logic        [ColumnW-1:0] col_s4;
  logic        [ ChunkW-1:0] chunk_s4;
  logic                      last_s4;
  logic                      pivot_s4;
  chunk_t                    data_s4;
  logic signed [   DotW-1:0] chunk_re_s4;
  logic signed [   DotW-1:0] chunk_im_s4;
  chunk_t                    updated;

  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic signed [ShiftedW-1:0] shift_re;
      logic signed [ShiftedW-1:0] shift_im;
      shift_re = ShiftedW'(term_re_s3[lane] >>> 15);
      shift_im = ShiftedW'(term_im_s3[lane] >>> 15);
      updated[lane].re = sat_entry((QrdEntryW + 3)'(a_s3[lane].re) - (QrdEntryW + 3)'(shift_re));
      updated[lane].im = sat_entry((QrdEntryW + 3)'(a_s3[lane].im) + (QrdEntryW + 3)'(shift_im));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s4  <= 1'b0;
      piv_valid_s4 <= 1'b0;
      dot_s4       <= 1'b0;
    end else begin
      wr_valid_s4  <= valid_s3 && op_s3.op == OpUpdate && !op_s3.pivot;
      piv_valid_s4 <= valid_s3 && (op_s3.pivot || op_s3.op == OpCopy);
      dot_s4       <= valid_s3 && op_s3.op == OpDot;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      col_s4 <= op_s3.col;
      chunk_s4 <= op_s3.chunk;
      last_s4 <= op_s3.last;
      pivot_s4 <= op_s3.pivot;
      data_s4 <= (op_s3.op == OpCopy) ? a_s3 : updated;
      chunk_re_s4 <= (DotW'(group_re_s3[0]) + DotW'(group_re_s3[1])) +
          (DotW'(group_re_s3[2]) + DotW'(group_re_s3[3]));
      chunk_im_s4 <= (DotW'(group_im_s3[0]) + DotW'(group_im_s3[1])) +
          (DotW'(group_im_s3[2]) + DotW'(group_im_s3[3]));
    end
  end

  // s5 dot accumulated over the chunks of a column. The first chunk starts the sum at 2^14 less
  // the lane rounding constants of the column, so r needs only a shift and a clamp.
  localparam int signed DotStartRe = 2 ** 14 - int'(Chunks * LaneCount) * 2 ** 14;
  localparam int signed DotStartIm = 2 ** 14 - int'(Chunks * LaneCount) * (2 ** 14 - 1);

  logic                      dot_valid_s5;
  logic        [ColumnW-1:0] col_s5;
  logic signed [   DotW-1:0] acc_re_s5;
  logic signed [   DotW-1:0] acc_im_s5;
  spt_cplx24_t               dot_r_s5;
  logic signed [   DotW-1:0] acc_re;
  logic signed [   DotW-1:0] acc_im;

  assign acc_re = ((chunk_s4 == '0) ? DotW'(DotStartRe) : acc_re_s5) + chunk_re_s4;
  assign acc_im = ((chunk_s4 == '0) ? DotW'(DotStartIm) : acc_im_s5) + chunk_im_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_valid_s5 <= 1'b0;
    end else begin
      dot_valid_s5 <= dot_s4 && last_s4;
    end
  end

  // r is clamped here so that the sequencer squares a registered value
  always_ff @(posedge clk) begin
    if (dot_s4) begin
      acc_re_s5 <= acc_re;
      acc_im_s5 <= acc_im;
    end
    if (dot_s4 && last_s4) begin
      col_s5      <= col_s4;
      dot_r_s5.re <= sat_r((DotW - 15)'(acc_re >>> 15));
      dot_r_s5.im <= sat_r((DotW - 15)'(acc_im >>> 15));
    end
  end

  assign wr_en_o     = wr_valid_s4;
  assign wr_col_o    = col_s4;
  assign wr_chunk_o  = chunk_s4;
  assign wr_data_o   = data_s4;
  assign piv_valid_o = piv_valid_s4;
  assign piv_norm_o  = pivot_s4;
  assign piv_chunk_o = chunk_s4;
  assign piv_last_o  = last_s4;
  assign piv_data_o  = data_s4;

  assign dot_valid_o = dot_valid_s5;
  assign dot_col_o   = col_s5;
  assign dot_r_o     = dot_r_s5;

endmodule

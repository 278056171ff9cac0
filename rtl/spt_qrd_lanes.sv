module spt_qrd_lanes
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          op_valid_i,
    input  spt_qrd_op_t                   op_i,
    input  spt_cplx24_t                   op_r_i,
    input  spt_qrd_chunk_t                ram_rdata_i,
    input  spt_qrd_qchunk_t               q_chunk_i,
    output logic                          wr_en_o,
    output logic            [ColumnW-1:0] wr_col_o,
    output logic            [ ChunkW-1:0] wr_chunk_o,
    output spt_qrd_chunk_t                wr_data_o,
    output logic                          piv_valid_o,
    output logic                          piv_norm_o,
    output logic            [ ChunkW-1:0] piv_chunk_o,
    output logic                          piv_last_o,
    output spt_qrd_chunk_t                piv_data_o,
    output logic                          dot_valid_o,
    output logic            [ColumnW-1:0] dot_col_o,
    output spt_cplx24_t                   dot_r_o
);

  localparam int unsigned ProdW = QrdEntryW + SampleW;
  localparam int unsigned LaneSumW = ProdW + 1;
  localparam int unsigned GroupSumW = LaneSumW + 2;
  localparam int unsigned Groups = 4;
  localparam int unsigned LanesPerGroup = Lanes / Groups;
  localparam int unsigned ShiftedW = LaneSumW - 15;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [LaneSumW-1:0] lane_sum_t;
  typedef logic signed [GroupSumW-1:0] group_sum_t;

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

  // s1 operand select
  logic                            valid_s1;
  spt_qrd_op_t                     op_s1;
  spt_qrd_chunk_t                  a_s1;
  spt_qrd_qchunk_t                 q_s1;
  logic signed     [QrdEntryW-1:0] x_s1     [Lanes][4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_i;
    end
  end

  // products 0 to 3 take q re, q im, q re, q im; a dot multiplies by a, an update by r
  always_ff @(posedge clk) begin
    if (op_valid_i) begin
      op_s1 <= op_i;
      a_s1  <= ram_rdata_i;
      q_s1  <= q_chunk_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (op_i.op == OpUpdate) begin
          x_s1[lane][0] <= op_r_i.re;
          x_s1[lane][1] <= op_r_i.im;
          x_s1[lane][2] <= op_r_i.im;
          x_s1[lane][3] <= op_r_i.re;
        end else begin
          x_s1[lane][0] <= ram_rdata_i[lane].re;
          x_s1[lane][1] <= ram_rdata_i[lane].im;
          x_s1[lane][2] <= ram_rdata_i[lane].im;
          x_s1[lane][3] <= ram_rdata_i[lane].re;
        end
      end
    end
  end

  // s2 products
  logic           valid_s2;
  spt_qrd_op_t    op_s2;
  spt_qrd_chunk_t a_s2;
  prod_t          prod_s2  [Lanes][4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      op_s2 <= op_s1;
      a_s2  <= a_s1;
      for (int lane = 0; lane < Lanes; lane++) begin
        prod_s2[lane][0] <= ProdW'(x_s1[lane][0]) * ProdW'(q_s1[lane].re);
        prod_s2[lane][1] <= ProdW'(x_s1[lane][1]) * ProdW'(q_s1[lane].im);
        prod_s2[lane][2] <= ProdW'(x_s1[lane][2]) * ProdW'(q_s1[lane].re);
        prod_s2[lane][3] <= ProdW'(x_s1[lane][3]) * ProdW'(q_s1[lane].im);
      end
    end
  end

  // s3 update term r q rounded by 2^15, or dot group sums of conj(q) a
  logic           valid_s3;
  spt_qrd_op_t    op_s3;
  spt_qrd_chunk_t a_s3;
  lane_sum_t      term_re_s3 [ Lanes];
  lane_sum_t      term_im_s3 [ Lanes];
  group_sum_t     group_re_s3[Groups];
  group_sum_t     group_im_s3[Groups];
  lane_sum_t      term_re    [ Lanes];
  lane_sum_t      term_im    [ Lanes];
  group_sum_t     group_re   [Groups];
  group_sum_t     group_im   [Groups];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      term_re[lane] = LaneSumW'(prod_s2[lane][0]) - LaneSumW'(prod_s2[lane][1]) +
          LaneSumW'(2 ** 14);
      term_im[lane] = LaneSumW'(prod_s2[lane][2]) + LaneSumW'(prod_s2[lane][3]) +
          LaneSumW'(2 ** 14);
    end
    for (int group = 0; group < Groups; group++) begin
      group_re[group] = '0;
      group_im[group] = '0;
      for (int member = 0; member < LanesPerGroup; member++) begin
        group_re[group] += GroupSumW'(prod_s2[group*LanesPerGroup+member][0]) +
            GroupSumW'(prod_s2[group*LanesPerGroup+member][1]);
        group_im[group] += GroupSumW'(prod_s2[group*LanesPerGroup+member][2]) -
            GroupSumW'(prod_s2[group*LanesPerGroup+member][3]);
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
      op_s3 <= op_s2;
      a_s3  <= a_s2;
      if (op_s2.op == OpDot) begin
        group_re_s3 <= group_re;
        group_im_s3 <= group_im;
      end else begin
        term_re_s3 <= term_re;
        term_im_s3 <= term_im;
      end
    end
  end

  // s4 update result, or the dot accumulated over the chunks of a column
  logic                         wr_valid_s4;
  logic                         piv_valid_s4;
  logic                         dot_valid_s4;
  logic           [ColumnW-1:0] col_s4;
  logic           [ ChunkW-1:0] chunk_s4;
  logic                         last_s4;
  logic                         pivot_s4;
  spt_qrd_chunk_t               data_s4;
  logic signed    [   DotW-1:0] acc_re_s4;
  logic signed    [   DotW-1:0] acc_im_s4;
  spt_qrd_chunk_t               updated;
  logic signed    [   DotW-1:0] chunk_re;
  logic signed    [   DotW-1:0] chunk_im;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [ShiftedW-1:0] shift_re;
      logic signed [ShiftedW-1:0] shift_im;
      shift_re = ShiftedW'(term_re_s3[lane] >>> 15);
      shift_im = ShiftedW'(term_im_s3[lane] >>> 15);
      updated[lane].re = sat_entry((QrdEntryW + 3)'(a_s3[lane].re) - (QrdEntryW + 3)'(shift_re));
      updated[lane].im = sat_entry((QrdEntryW + 3)'(a_s3[lane].im) - (QrdEntryW + 3)'(shift_im));
    end
    // the first chunk starts the sum at 2^14, so r needs only a shift and a clamp
    chunk_re = (op_s3.chunk == '0) ? DotW'(2 ** 14) : acc_re_s4;
    chunk_im = (op_s3.chunk == '0) ? DotW'(2 ** 14) : acc_im_s4;
    for (int group = 0; group < Groups; group++) begin
      chunk_re += DotW'(group_re_s3[group]);
      chunk_im += DotW'(group_im_s3[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s4  <= 1'b0;
      piv_valid_s4 <= 1'b0;
      dot_valid_s4 <= 1'b0;
    end else begin
      wr_valid_s4  <= valid_s3 && op_s3.op == OpUpdate && !op_s3.pivot;
      piv_valid_s4 <= valid_s3 && (op_s3.pivot || op_s3.op == OpCopy);
      dot_valid_s4 <= valid_s3 && op_s3.op == OpDot && op_s3.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      col_s4   <= op_s3.col;
      chunk_s4 <= op_s3.chunk;
      last_s4  <= op_s3.last;
      pivot_s4 <= op_s3.pivot;
      if (op_s3.op == OpDot) begin
        acc_re_s4 <= chunk_re;
        acc_im_s4 <= chunk_im;
      end else begin
        data_s4 <= (op_s3.op == OpCopy) ? a_s3 : updated;
      end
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

  assign dot_valid_o = dot_valid_s4;
  assign dot_col_o   = col_s4;
  assign dot_r_o.re  = sat_r((DotW - 15)'(acc_re_s4 >>> 15));
  assign dot_r_o.im  = sat_r((DotW - 15)'(acc_im_s4 >>> 15));

endmodule

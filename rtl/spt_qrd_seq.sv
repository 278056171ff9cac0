module spt_qrd_seq
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start_i,
    input  logic          [LayerCountW-1:0]             start_layers_i,
    input  logic          [  MaxLayers-1:0][       1:0] start_qam_i,
    input  logic          [  MaxLayers-1:0][ NormW-1:0] start_norm_i,
    input  logic          [    ColumnW-1:0]             start_pivot_i,
    output logic                                        done_o,
    output logic                                        rd_en_o,
    output logic          [BufferAddrW-1:0]             rd_addr_o,
    output logic                                        op_valid_o,
    output spt_qrd_op_t                                 op_o,
    output spt_cplx24_t                                 op_r_o,
    output logic          [     ChunkW-1:0]             q_rd_chunk_o,
    input  logic                                        dot_valid_i,
    input  logic          [    ColumnW-1:0]             dot_col_i,
    input  spt_cplx24_t                                 dot_r_i,
    input  logic                                        norm_valid_i,
    input  logic          [      NormW-1:0]             norm_i,
    input  logic                                        qcol_valid_i,
    output logic          [     LayerW-1:0]             qcol_index_o,
    output logic                                        qpass_valid_o,
    output logic          [     ChunkW-1:0]             qpass_chunk_o,
    output logic          [       InvW-1:0]             qpass_inv_o,
    output logic          [     ShiftW-1:0]             qpass_shift_o,
    output logic                                        sqrt_start_o,
    output logic          [      NormW-1:0]             sqrt_norm_o,
    input  logic                                        sqrt_root_valid_i,
    input  logic          [      RootW-1:0]             sqrt_root_i,
    input  logic                                        sqrt_done_i,
    input  logic          [       InvW-1:0]             sqrt_inv_i,
    input  logic          [     ShiftW-1:0]             sqrt_shift_i,
    output logic                                        lvl_valid_o,
    output logic                                        lvl_diag_o,
    output spt_cplx24_t                                 lvl_r_o,
    output spt_qam_e                                    lvl_qam_o,
    output spt_qrd_user_t                               lvl_user_o,
    output logic          [  MaxLayers-1:0][LayerW-1:0] perm_o,
    output logic                                        perm_valid_o
);

  // squares of r in two halves, split at bit 12 of the second factor
  localparam int unsigned SplitW = 12;
  localparam int unsigned DownHalfW = RW + SplitW + 1;

  typedef logic signed [DownHalfW-1:0] down_half_t;

  function automatic down_half_t square_low(input logic signed [RW-1:0] value);
    square_low = DownHalfW'(value) * DownHalfW'(signed'({1'b0, value[SplitW-1:0]}));
  endfunction

  function automatic down_half_t square_high(input logic signed [RW-1:0] value);
    logic signed [RW-SplitW-1:0] high;
    high = value[RW-1:SplitW];
    square_high = DownHalfW'(value) * DownHalfW'(high);
  endfunction

  typedef enum logic [2:0] {
    StIdle,
    StFirst,
    StWaitInv,
    StQpass,
    StDot,
    StPick,
    StUpdate,
    StFinish
  } state_e;

  state_e                                    state_q;
  logic        [LayerCountW-1:0]             layers_q;
  logic        [  MaxLayers-1:0][       1:0] qam_q;
  logic        [  MaxLayers-1:0][ NormW-1:0] norm_q;
  logic        [  MaxLayers-1:0]             remaining_q;
  logic        [  MaxLayers-1:0]             iter_q;
  logic        [    ColumnW-1:0]             pivot_q;
  logic                                      pivot_first_q;
  logic        [     ChunkW-1:0]             chunk_q;
  logic        [     LayerW-1:0]             step_q;
  logic        [     LayerW-1:0]             sqrt_step_q;
  logic        [LayerCountW-1:0]             perm_count_q;
  logic        [  MaxLayers-1:0][LayerW-1:0] perm_q;
  logic        [LayerCountW-1:0]             qcol_count_q;
  logic                                      inv_valid_q;
  logic        [LayerCountW-1:0]             dots_pending_q;
  spt_cplx24_t                               r_col_q        [MaxLayers];

  // lowest column still to issue
  logic        [    ColumnW-1:0]             iter_col;
  logic                                      iter_last;

  always_comb begin
    iter_col = '0;
    for (int col = MaxLayers - 1; col >= 0; col--) begin
      if (iter_q[col]) begin
        iter_col = ColumnW'(col);
      end
    end
    iter_last = (iter_q & (iter_q - MaxLayers'(1))) == '0;
  end

  // issue register feeding the ram read and the pivot unit
  logic        issue_valid;
  spt_qrd_op_t issue_op;
  logic        issue_valid_q;
  spt_qrd_op_t issue_op_q;
  spt_cplx24_t issue_r_q;
  logic        chunk_last;

  assign chunk_last = chunk_q == ChunkW'(Chunks - 1);

  // The q pass runs on its own counter, one chunk a cycle from the cycle in which the reciprocal is
  // seen. The dots of the step start QpassLead cycles after it, the earliest cycle in which each dot
  // chunk still finds its q chunk written when the lanes take it.
  localparam int unsigned QpassLead = 3;

  logic              qpass_start;
  logic              qpass_active_q;
  logic [ChunkW-1:0] qpass_chunk_q;
  logic              issue_qpass;
  logic [ChunkW-1:0] issue_qpass_chunk;
  logic              issue_qpass_q;
  logic [ChunkW-1:0] issue_qpass_chunk_q;

  assign qpass_start = state_q == StWaitInv && (inv_valid_q || sqrt_done_i);
  assign issue_qpass = qpass_start || qpass_active_q;
  assign issue_qpass_chunk = qpass_active_q ? qpass_chunk_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qpass_active_q <= 1'b0;
      qpass_chunk_q  <= '0;
    end else if (qpass_start) begin
      qpass_active_q <= 1'b1;
      qpass_chunk_q  <= ChunkW'(1);
    end else if (qpass_active_q) begin
      qpass_chunk_q <= qpass_chunk_q + ChunkW'(1);
      if (qpass_chunk_q == ChunkW'(Chunks - 1)) begin
        qpass_active_q <= 1'b0;
        qpass_chunk_q  <= '0;
      end
    end
  end

  always_comb begin
    issue_valid    = 1'b0;
    issue_op.op    = OpDot;
    issue_op.col   = iter_col;
    issue_op.chunk = chunk_q;
    issue_op.last  = chunk_last;
    issue_op.pivot = 1'b0;
    unique case (state_q)
      StFirst: begin
        issue_valid  = 1'b1;
        issue_op.op  = OpCopy;
        issue_op.col = pivot_q;
      end
      StDot:   issue_valid = 1'b1;
      StUpdate: begin
        issue_valid = 1'b1;
        issue_op.op = OpUpdate;
        if (pivot_first_q) begin
          issue_op.col   = pivot_q;
          issue_op.pivot = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_qpass_q <= 1'b0;
      op_valid_o    <= 1'b0;
    end else begin
      issue_valid_q <= issue_valid;
      issue_qpass_q <= issue_qpass;
      op_valid_o    <= issue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      issue_op_q <= issue_op;
      issue_r_q  <= r_col_q[issue_op.col];
    end
    if (issue_qpass) begin
      issue_qpass_chunk_q <= issue_qpass_chunk;
    end
    if (issue_valid_q) begin
      op_o   <= issue_op_q;
      op_r_o <= issue_r_q;
    end
  end

  assign rd_en_o       = issue_valid_q;
  assign rd_addr_o     = buffer_addr(issue_op_q.col, issue_op_q.chunk);
  assign qpass_valid_o = issue_qpass_q;
  assign qpass_chunk_o = issue_qpass_chunk_q;
  assign qpass_inv_o   = sqrt_inv_i;
  assign qpass_shift_o = sqrt_shift_i;
  assign q_rd_chunk_o  = op_o.chunk;

  // norm downdate and running least-norm pick in column order
  logic                     down_valid_q;
  logic       [ColumnW-1:0] down_col_q;
  down_half_t               down_re_q    [2];
  down_half_t               down_im_q    [2];
  logic                     best_valid_q;
  logic       [ColumnW-1:0] best_col_q;
  logic       [  NormW-1:0] best_norm_q;
  logic       [  NormW-1:0] down_norm;

  logic                     down_better;
  logic       [ColumnW-1:0] pick_col;
  logic                     pick_ready;

  // The comparison with the best norm is the sign of norm - sq - best, formed in parallel with the
  // downdate instead of after it. A clamped norm is zero, below any best other than zero.
  always_comb begin
    logic [NormW:0] diff;
    logic [NormW+1:0] margin;
    logic down_lower;
    diff = {1'b0, norm_q[down_col_q]} - (NormW + 1)'(down_re_q[0]) -
        ((NormW + 1)'(down_re_q[1]) << SplitW) - (NormW + 1)'(down_im_q[0]) -
        ((NormW + 1)'(down_im_q[1]) << SplitW);
    margin = {2'b00, norm_q[down_col_q]} - (NormW + 2)'(down_re_q[0]) -
        ((NormW + 2)'(down_re_q[1]) << SplitW) - (NormW + 2)'(down_im_q[0]) -
        ((NormW + 2)'(down_im_q[1]) << SplitW) - {2'b00, best_norm_q};
    down_norm = diff[NormW] ? '0 : diff[NormW-1:0];
    down_lower = diff[NormW] ? best_norm_q != '0 : margin[NormW+1];
    down_better = down_valid_q && (!best_valid_q || down_lower);
    pick_col = down_better ? down_col_q : best_col_q;
    pick_ready = dots_pending_q == LayerCountW'(down_valid_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_valid_q <= 1'b0;
    end else begin
      down_valid_q <= dot_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (dot_valid_i) begin
      down_col_q <= dot_col_i;
      down_re_q[0] <= square_low(dot_r_i.re);
      down_re_q[1] <= square_high(dot_r_i.re);
      down_im_q[0] <= square_low(dot_r_i.im);
      down_im_q[1] <= square_high(dot_r_i.im);
      r_col_q[dot_col_i] <= dot_r_i;
    end
  end

  // step control
  logic last_col_chunk;

  assign last_col_chunk = chunk_last && iter_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= StIdle;
      chunk_q        <= '0;
      iter_q         <= '0;
      remaining_q    <= '0;
      pivot_first_q  <= 1'b0;
      step_q         <= '0;
      perm_count_q   <= '0;
      qcol_count_q   <= '0;
      inv_valid_q    <= 1'b0;
      dots_pending_q <= '0;
      best_valid_q   <= 1'b0;
      done_o         <= 1'b0;
    end else begin
      done_o <= 1'b0;

      if (sqrt_done_i) begin
        inv_valid_q <= 1'b1;
      end

      if (qcol_valid_i) begin
        qcol_count_q <= qcol_count_q + LayerCountW'(1);
      end

      if (down_better) begin
        best_valid_q <= 1'b1;
      end

      if (state_q == StDot && chunk_last) begin
        dots_pending_q <= dots_pending_q + LayerCountW'(1) - LayerCountW'(down_valid_q);
      end else if (down_valid_q) begin
        dots_pending_q <= dots_pending_q - LayerCountW'(1);
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StFirst;
            chunk_q <= '0;
            remaining_q  <= ((MaxLayers'(1) << start_layers_i) - MaxLayers'(1)) &
                ~(MaxLayers'(1) << start_pivot_i);
            step_q <= '0;
            perm_count_q <= LayerCountW'(1);
            qcol_count_q <= '0;
            inv_valid_q <= 1'b0;
          end
        end
        StFirst: begin
          chunk_q <= chunk_q + ChunkW'(1);
          if (chunk_last) begin
            chunk_q <= '0;
            state_q <= StWaitInv;
          end
        end
        StWaitInv: begin
          if (qpass_start) begin
            inv_valid_q <= 1'b0;
            state_q     <= StQpass;
            chunk_q     <= '0;
          end
        end
        StQpass: begin
          chunk_q <= chunk_q + ChunkW'(1);
          if (chunk_q == ChunkW'(QpassLead - 2)) begin
            chunk_q <= '0;
            iter_q  <= remaining_q;
            if (remaining_q == '0) begin
              state_q <= StFinish;
            end else begin
              state_q      <= StDot;
              best_valid_q <= 1'b0;
            end
          end
        end
        StDot: begin
          chunk_q <= chunk_q + ChunkW'(1);
          if (chunk_last) begin
            chunk_q <= '0;
            iter_q  <= iter_q & (iter_q - MaxLayers'(1));
          end
          if (last_col_chunk) begin
            state_q <= StPick;
          end
        end
        StPick: begin
          if (pick_ready) begin
            state_q       <= StUpdate;
            remaining_q   <= remaining_q & ~(MaxLayers'(1) << pick_col);
            iter_q        <= remaining_q & ~(MaxLayers'(1) << pick_col);
            pivot_first_q <= 1'b1;
            step_q        <= step_q + LayerW'(1);
            perm_count_q  <= perm_count_q + LayerCountW'(1);
          end
        end
        StUpdate: begin
          chunk_q <= chunk_q + ChunkW'(1);
          if (chunk_last) begin
            chunk_q <= '0;
            if (pivot_first_q) begin
              pivot_first_q <= 1'b0;
            end else begin
              iter_q <= iter_q & (iter_q - MaxLayers'(1));
            end
          end
          if (chunk_last && (pivot_first_q ? iter_q == '0 : iter_last)) begin
            state_q <= StWaitInv;
          end
        end
        StFinish: begin
          if (qcol_count_q == layers_q) begin
            state_q <= StIdle;
            done_o  <= 1'b1;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // The load-time values are taken in every idle cycle, because the start decision arrives late
  // from the unit's ports. Only the order and the layer count, which the slot record still reads
  // after the group, wait for the start.
  always_ff @(posedge clk) begin
    if (state_q == StIdle) begin
      qam_q   <= start_qam_i;
      norm_q  <= start_norm_i;
      pivot_q <= start_pivot_i;
    end
    if (state_q == StIdle && start_i) begin
      layers_q  <= start_layers_i;
      perm_q    <= '0;
      perm_q[0] <= start_pivot_i;
    end
    if (down_valid_q) begin
      norm_q[down_col_q] <= down_norm;
      if (down_better) begin
        best_col_q  <= down_col_q;
        best_norm_q <= down_norm;
      end
    end
    if (state_q == StPick && pick_ready) begin
      pivot_q                   <= pick_col;
      perm_q[step_q+LayerW'(1)] <= pick_col;
    end
  end

  // square roots: the first pivot uses its load-time norm, later ones the recomputed norm, which
  // never arrives while idle
  assign sqrt_start_o = (state_q == StIdle && start_i) || norm_valid_i;
  assign sqrt_norm_o  = (state_q == StIdle) ? start_norm_i[start_pivot_i] : norm_i;

  always_ff @(posedge clk) begin
    if (state_q == StIdle && start_i) begin
      sqrt_step_q <= '0;
    end else if (norm_valid_i) begin
      sqrt_step_q <= step_q;
    end
  end

  // level-constant entries: diagonals from the root, off-diagonals from the dots
  always_comb begin
    lvl_valid_o      = sqrt_root_valid_i || dot_valid_i;
    lvl_diag_o       = sqrt_root_valid_i;
    lvl_r_o          = dot_r_i;
    lvl_qam_o        = spt_qam_e'(qam_q[dot_col_i]);
    lvl_user_o.diag  = sqrt_root_valid_i;
    lvl_user_o.spare = 1'b0;
    lvl_user_o.row   = step_q;
    lvl_user_o.col   = dot_col_i;
    if (sqrt_root_valid_i) begin
      lvl_r_o.re     = sqrt_root_i > RootW'(2 ** (RW - 1) - 1) ? RW'(2 ** (RW - 1) - 1) :
          RW'(sqrt_root_i);
      lvl_r_o.im = '0;
      lvl_qam_o = spt_qam_e'(qam_q[perm_q[sqrt_step_q]]);
      lvl_user_o.row = sqrt_step_q;
      lvl_user_o.col = '0;
    end
  end

  assign qcol_index_o = qcol_count_q[LayerW-1:0];
  assign perm_o       = perm_q;
  assign perm_valid_o = perm_count_q == layers_q;

endmodule

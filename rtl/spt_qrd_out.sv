module spt_qrd_out
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start_i,
    input  logic             [LayerCountW-1:0]             start_layers_i,
    input  logic                                           lvl_valid_i,
    // the spare user bit only pads the entry tag to the level-constant port width
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_qrd_user_t                                  lvl_user_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spt_cplx24_t                                    lvl_rs_i,
    input  spt_layer_const_t                               lvl_const_i,
    input  logic             [  MaxLayers-1:0][LayerW-1:0] perm_i,
    input  logic                                           perm_valid_i,
    input  spt_slot_hdr_t                                  hdr_i,
    output logic                                           wr_en_o,
    output logic             [            3:0]             wr_beat_o,
    output logic             [  SlotDataW-1:0]             wr_data_o,
    output logic                                           done_o
);

  localparam int unsigned ConstBeats = MaxLayers / 2;
  localparam int unsigned RsPerBeat = 5;
  localparam int unsigned RsBeatW = 3;
  localparam int unsigned RsCountW = 5;
  localparam int unsigned ConstW = $bits(spt_layer_const_t);
  localparam int unsigned HalfW = SlotDataW / 2;

  function automatic logic [RsCountW-1:0] rs_entries(logic [LayerCountW-1:0] layers);
    rs_entries = RsCountW'((32'(layers) * (32'(layers) - 1)) >> 1);
  endfunction

  function automatic logic [RsBeatW-1:0] rs_beats(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd2, 4'd3: rs_beats = 3'd1;
      4'd4, 4'd5: rs_beats = 3'd2;
      4'd6:       rs_beats = 3'd3;
      4'd7:       rs_beats = 3'd5;
      4'd8:       rs_beats = 3'd6;
      default:    rs_beats = 3'd0;
    endcase
  endfunction

  logic                               active_q;
  logic             [LayerCountW-1:0] layers_q;
  logic             [LayerCountW-1:0] const_beats_q;
  spt_layer_const_t                   const_q       [MaxLayers];
  logic             [  MaxLayers-1:0] const_valid_q;
  logic             [ ConstBeats-1:0] const_done_q;
  spt_cplx24_t                        rs_q          [MaxLayers] [MaxLayers];
  logic             [   RsCountW-1:0] rs_count_q;
  logic                               hdr_done_q;
  logic             [    RsBeatW-1:0] rs_beat_q;
  logic             [     LayerW-1:0] walk_row_q;
  logic             [     LayerW-1:0] walk_col_q;

  // constant beats ready to go
  logic             [ ConstBeats-1:0] const_ready;
  logic             [ ConstBeats-1:0] const_needed;

  always_comb begin
    for (int beat = 0; beat < ConstBeats; beat++) begin
      const_needed[beat] = LayerCountW'(2 * beat) < layers_q;
      const_ready[beat] = const_needed[beat] && !const_done_q[beat] && const_valid_q[2*beat] &&
          (LayerCountW'(2 * beat + 1) >= layers_q || const_valid_q[2*beat+1]);
    end
  end

  logic       const_pick_valid;
  logic [1:0] const_pick;

  always_comb begin
    const_pick_valid = 1'b0;
    const_pick       = '0;
    for (int beat = ConstBeats - 1; beat >= 0; beat--) begin
      if (const_ready[beat]) begin
        const_pick_valid = 1'b1;
        const_pick       = 2'(beat);
      end
    end
  end

  // rs entries gathered one a cycle at the walker, upper triangle row by row, five to a beat
  logic                           rs_arrived;
  logic                           gather;
  logic                           gather_end;
  logic [     2*RW-1:0]           gather_entry;
  logic [     LayerW:0]           walk_row_next;
  logic [     LayerW:0]           walk_col_next;
  logic [RsPerBeat-1:0][2*RW-1:0] rs_beat_data_q;
  logic [          2:0]           rs_slot_q;
  logic                           rs_full_q;
  logic                           walk_end_q;
  logic                           rs_write;

  assign rs_arrived = active_q && perm_valid_i && rs_count_q == rs_entries(layers_q);
  assign gather = rs_arrived && !walk_end_q && (!rs_full_q || rs_write);
  assign gather_entry = rs_q[walk_row_q][perm_i[walk_col_q]];

  always_comb begin
    walk_row_next = {1'b0, walk_row_q};
    walk_col_next = {1'b0, walk_col_q} + (LayerW + 1)'(1);
    if (LayerCountW'(walk_col_next) >= layers_q) begin
      walk_row_next = walk_row_next + (LayerW + 1)'(1);
      walk_col_next = walk_row_next + (LayerW + 1)'(1);
    end
  end

  assign gather_end = LayerCountW'(walk_row_next) + LayerCountW'(1) >= layers_q;

  // one beat a cycle: constants first, then the header and the rs beats
  logic rs_ready;
  logic hdr_ready;
  logic hdr_write;
  logic all_done;

  assign hdr_ready = active_q && perm_valid_i && !hdr_done_q;
  assign rs_ready = active_q && rs_full_q;
  assign hdr_write = !const_pick_valid && hdr_ready;
  assign rs_write = !const_pick_valid && !hdr_ready && rs_ready;
  assign all_done = active_q && (const_done_q == const_needed) && hdr_done_q &&
      rs_beat_q == rs_beats(
      layers_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      const_valid_q <= '0;
      const_done_q  <= '0;
      rs_count_q    <= '0;
      hdr_done_q    <= 1'b0;
      rs_beat_q     <= '0;
      rs_slot_q     <= '0;
      rs_full_q     <= 1'b0;
      walk_end_q    <= 1'b0;
      wr_en_o       <= 1'b0;
      done_o        <= 1'b0;
    end else begin
      wr_en_o <= active_q && (const_pick_valid || hdr_ready || rs_ready);
      done_o  <= 1'b0;
      if (start_i) begin
        active_q      <= 1'b1;
        const_valid_q <= '0;
        const_done_q  <= '0;
        rs_count_q    <= '0;
        hdr_done_q    <= 1'b0;
        rs_beat_q     <= '0;
        rs_slot_q     <= '0;
        rs_full_q     <= 1'b0;
        walk_end_q    <= start_layers_i <= LayerCountW'(1);
      end else if (active_q) begin
        if (lvl_valid_i) begin
          if (lvl_user_i.diag) begin
            const_valid_q[lvl_user_i.row] <= 1'b1;
          end else begin
            rs_count_q <= rs_count_q + RsCountW'(1);
          end
        end
        if (const_pick_valid) begin
          const_done_q[const_pick] <= 1'b1;
        end
        if (hdr_write) begin
          hdr_done_q <= 1'b1;
        end
        if (rs_write) begin
          rs_beat_q <= rs_beat_q + RsBeatW'(1);
          rs_full_q <= 1'b0;
        end
        if (gather) begin
          if (rs_slot_q == 3'(RsPerBeat - 1) || gather_end) begin
            rs_slot_q <= '0;
            rs_full_q <= 1'b1;
          end else begin
            rs_slot_q <= rs_slot_q + 3'd1;
          end
          if (gather_end) begin
            walk_end_q <= 1'b1;
          end
        end
        if (all_done && !wr_en_o) begin
          active_q <= 1'b0;
          done_o   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      layers_q      <= start_layers_i;
      const_beats_q <= (start_layers_i + LayerCountW'(1)) >> 1;
      walk_row_q    <= '0;
      walk_col_q    <= LayerW'(1);
    end else if (gather) begin
      walk_row_q <= walk_row_next[LayerW-1:0];
      walk_col_q <= walk_col_next[LayerW-1:0];
    end
    if (gather) begin
      if (rs_slot_q == '0) begin
        rs_beat_data_q <= '0;
      end
      rs_beat_data_q[rs_slot_q] <= gather_entry;
    end
    if (lvl_valid_i) begin
      if (lvl_user_i.diag) begin
        const_q[lvl_user_i.row] <= lvl_const_i;
      end else begin
        rs_q[lvl_user_i.row][lvl_user_i.col] <= lvl_rs_i;
      end
    end
    if (const_pick_valid) begin
      wr_beat_o <= 4'(const_pick) + 4'd1;
      wr_data_o <= '0;
      wr_data_o[ConstW-1:0] <= const_q[2*const_pick];
      if (LayerCountW'({const_pick, 1'b1}) < layers_q) begin
        wr_data_o[HalfW+ConstW-1:HalfW] <= const_q[2*const_pick+1];
      end
    end else if (hdr_ready) begin
      wr_beat_o <= '0;
      wr_data_o <= SlotDataW'(hdr_i);
    end else begin
      wr_beat_o <= 4'd1 + const_beats_q + 4'(rs_beat_q);
      wr_data_o <= SlotDataW'(rs_beat_data_q);
    end
  end


endmodule

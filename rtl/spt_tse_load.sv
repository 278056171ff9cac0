module spt_tse_load
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sto_eng_load_valid_i,
    // the backend decodes the engine field, so it is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_load_beat_t                sto_eng_load_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          load_tse_hdr_valid_o,
    output logic           [ContextW-1:0] load_tse_hdr_ctx_o,
    output spt_load_hdr_t                 load_tse_hdr_o,
    output logic                          load_tse_last_valid_o,
    output logic           [ContextW-1:0] load_tse_last_ctx_o,
    output logic                          load_tse_copy_done_o,
    output logic           [ContextW-1:0] load_tse_copy_ctx_o,
    output logic                          load_row_wen_o,
    output logic           [RowAddrW-1:0] load_row_waddr_o,
    output spt_tse_row_t                  load_row_even_o,
    output spt_tse_row_t                  load_row_odd_o,
    output logic                          load_apri_wen_o,
    output logic           [ContextW-1:0] load_apri_ctx_o,
    output spt_apri_row_t                 load_apri_o
);

  localparam int unsigned LaneW = 3;
  localparam int unsigned EntryW = 2 * RW;
  localparam int unsigned PairW = 2;

  // word and lane of an Rs entry for a given layer count, counted out to avoid a divide
  function automatic int unsigned rs_word(int unsigned layers, int unsigned row, int unsigned col);
    int unsigned entry;
    int unsigned word;
    int unsigned lane;
    entry = 0;
    for (int unsigned r = 0; r < row; r++) entry += layers - 1 - r;
    entry += col - row - 1;
    word = 1 + (layers + 1) / 2;
    lane = 0;
    for (int unsigned e = 0; e < entry; e++) begin
      if (lane == 4) begin
        lane = 0;
        word++;
      end else begin
        lane++;
      end
    end
    return word;
  endfunction

  function automatic int unsigned rs_lane(int unsigned layers, int unsigned row, int unsigned col);
    int unsigned entry;
    int unsigned lane;
    entry = 0;
    for (int unsigned r = 0; r < row; r++) entry += layers - 1 - r;
    entry += col - row - 1;
    lane = 0;
    for (int unsigned e = 0; e < entry; e++) begin
      lane = lane == 4 ? 0 : lane + 1;
    end
    return lane;
  endfunction

  logic                                               beat_mine;
  logic                                               beat_header;
  logic             [    LayerCountW-1:0]             beat_layers;
  logic             [      LoadBeatW-1:0]             beat_index;
  logic             [      LoadDataW-1:0]             beat_data;
  spt_load_hdr_t                                      beat_hdr;
  logic             [    LayerCountW-1:0]             layers_q;
  logic                                               apri_q;
  logic             [      MaxLayers-1:0][LayerW-1:0] perm_q;
  logic             [      MaxLayers-1:0][       1:0] qam_q;
  logic             [      LoadBeatW-1:0]             vec_base;
  logic             [      LoadBeatW-1:0]             apri_base;

  logic             [         EntryW-1:0]             stage_rs            [MaxLayers] [RowSlots];
  logic             [         2*VecW-1:0]             stage_ybar_q        [MaxLayers];
  spt_layer_const_t                                   stage_lc_q          [MaxLayers];
  logic             [MaxBitsPerLayer-1:0][  LlrW-1:0] stage_apri_q        [MaxLayers];

  logic                                               copy_active_q;
  logic             [       ContextW-1:0]             copy_ctx_q;
  logic             [          PairW-1:0]             copy_pair_q;
  logic             [          PairW-1:0]             copy_last_pair_q;
  logic             [    LayerCountW-1:0]             copy_layers_q;
  logic                                               copy_apri_q;
  logic                                               copy_done_q;
  logic             [       ContextW-1:0]             copy_done_ctx_q;
  logic                                               pending_q;
  logic             [       ContextW-1:0]             pending_ctx_q;
  logic             [          PairW-1:0]             pending_last_pair_q;
  logic             [    LayerCountW-1:0]             pending_layers_q;
  logic                                               pending_apri_q;
  logic             [          PairW-1:0]             last_pair;
  logic                                               copy_finish;
  logic                                               start_now;

  assign beat_mine = sto_eng_load_valid_i;
  assign beat_index = sto_eng_load_i.beat;
  assign beat_header = beat_mine && beat_index == '0;
  assign beat_data = sto_eng_load_i.data;
  assign beat_hdr = spt_load_hdr_t'(beat_data[$bits(spt_load_hdr_t)-1:0]);
  assign vec_base = slot_words(layers_q);
  assign apri_base = load_words(layers_q);

  // header
  assign load_tse_hdr_valid_o = beat_header;
  assign load_tse_hdr_ctx_o = sto_eng_load_i.ctx;
  assign load_tse_hdr_o = beat_hdr;
  assign load_tse_last_valid_o = beat_mine && sto_eng_load_i.last;
  assign load_tse_last_ctx_o = sto_eng_load_i.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_q <= '0;
      apri_q   <= 1'b0;
      perm_q   <= '0;
      qam_q    <= '0;
    end else if (beat_header) begin
      layers_q <= beat_hdr.job.layers;
      apri_q   <= beat_hdr.job.apri;
      perm_q   <= beat_hdr.job.perm;
      qam_q    <= beat_hdr.job.qam;
    end
  end

  // the first constant word comes in the header beat, before layers_q holds the new tree
  assign beat_layers = beat_header ? beat_hdr.job.layers : layers_q;

  // staging rows, word w in half w % 2 of beat w / 2
  for (genvar k = 0; k < MaxLayers; k++) begin : gen_stage
    localparam int unsigned ConstWord = 1 + k / 2;

    logic [LoadBeatW-1:0] vec_word;
    logic [   EntryW-1:0] vec_entry;

    always_ff @(posedge clk) begin
      if (beat_mine && LayerCountW'(k) < beat_layers && beat_index == LoadBeatW'(ConstWord / 2)) begin
        stage_lc_q[k] <= spt_layer_const_t
            '(beat_data[(ConstWord%2)*SlotDataW+(k%2)*128+:$bits(spt_layer_const_t)]);
      end
    end

    assign vec_word = vec_base + LoadBeatW'(k / 5);
    assign vec_entry = vec_word[0] ? beat_data[SlotDataW+(k%5)*EntryW+:EntryW] :
        beat_data[(k%5)*EntryW+:EntryW];

    always_ff @(posedge clk) begin
      if (beat_mine && LayerCountW'(k) < layers_q && beat_index == vec_word >> 1) begin
        stage_ybar_q[k] <= vec_entry;
      end
    end

    for (genvar m = k + 1; m < MaxLayers; m++) begin : gen_rs
      logic             hit;
      logic             half;
      logic [LaneW-1:0] lane;

      always_comb begin
        hit  = 1'b0;
        half = 1'b0;
        lane = '0;
        for (int unsigned layers = m + 1; layers <= MaxLayers; layers++) begin
          if (layers_q == LayerCountW'(layers) && beat_index == LoadBeatW'(rs_word(
                  layers, k, m
              ) / 2)) begin
            hit  = 1'b1;
            half = 1'(rs_word(layers, k, m) % 2);
            lane = LaneW'(rs_lane(layers, k, m));
          end
        end
      end

      logic [EntryW-1:0] entry_q;

      always_ff @(posedge clk) begin
        if (beat_mine && hit) begin
          entry_q <= beat_data[half*SlotDataW+lane*EntryW+:EntryW];
        end
      end

      assign stage_rs[k][m-1] = entry_q;
    end

    for (genvar m = 1; m <= k; m++) begin : gen_unused
      assign stage_rs[k][m-1] = '0;
    end
  end

  // a-priori bytes of each sorted layer, from the block word that holds its original layer
  // Word 0 of the block (original layers 0 to 3) follows the vector words and word 1 comes next.
  // The bytes are kept in tree order within the layer, real part first, and labels past the
  // layer's order are zeroed here, so every reader can take the block as it is.
  for (genvar m = 0; m < MaxLayers; m++) begin : gen_apri_stage
    logic [      LayerW-1:0] source;
    logic [   LoadBeatW-1:0] apri_word;
    logic [   SlotDataW-1:0] word_data;
    logic [LabelsPerDim-1:0] labels;

    assign source = perm_q[m];
    assign apri_word = apri_base + LoadBeatW'(source[LayerW-1]);
    assign word_data = apri_word[0] ? beat_data[SlotDataW+:SlotDataW] : beat_data[SlotDataW-1:0];
    assign labels = label_valid(spt_qam_e'(qam_q[source]));

    always_ff @(posedge clk) begin
      if (beat_mine && apri_q && LayerCountW'(m) < layers_q && beat_index == apri_word >> 1) begin
        for (int part = 0; part < 2; part++) begin
          for (int label = 0; label < LabelsPerDim; label++) begin
            stage_apri_q[m][part*LabelsPerDim+label] <= labels[label] ?
                word_data[source[1:0]*MaxBitsPerLayer*LlrW+(2*label+part)*LlrW+:LlrW] : '0;
          end
        end
      end
    end
  end

  // row copy, two sorted layers a cycle
  assign last_pair   = PairW'((layers_q - 1'b1) >> 1);
  assign copy_finish = copy_active_q && copy_pair_q == copy_last_pair_q;
  assign start_now   = load_tse_last_valid_o && (!copy_active_q || copy_finish) && !pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_active_q       <= 1'b0;
      copy_ctx_q          <= '0;
      copy_pair_q         <= '0;
      copy_last_pair_q    <= '0;
      copy_layers_q       <= '0;
      copy_apri_q         <= 1'b0;
      pending_q           <= 1'b0;
      pending_ctx_q       <= '0;
      pending_last_pair_q <= '0;
      pending_layers_q    <= '0;
      pending_apri_q      <= 1'b0;
      copy_done_q         <= 1'b0;
      copy_done_ctx_q     <= '0;
    end else begin
      copy_done_q     <= copy_finish;
      copy_done_ctx_q <= copy_ctx_q;

      if (start_now) begin
        copy_active_q    <= 1'b1;
        copy_ctx_q       <= load_tse_last_ctx_o;
        copy_pair_q      <= '0;
        copy_last_pair_q <= last_pair;
        copy_layers_q    <= layers_q;
        copy_apri_q      <= apri_q;
      end else if (copy_finish && pending_q) begin
        copy_active_q    <= 1'b1;
        copy_ctx_q       <= pending_ctx_q;
        copy_pair_q      <= '0;
        copy_last_pair_q <= pending_last_pair_q;
        copy_layers_q    <= pending_layers_q;
        copy_apri_q      <= pending_apri_q;
      end else if (copy_finish) begin
        copy_active_q <= 1'b0;
      end else if (copy_active_q) begin
        copy_pair_q <= copy_pair_q + 1'b1;
      end

      // an element that ends while the previous copy runs waits one cycle at most
      if (load_tse_last_valid_o && !start_now) begin
        pending_q           <= 1'b1;
        pending_ctx_q       <= load_tse_last_ctx_o;
        pending_last_pair_q <= last_pair;
        pending_layers_q    <= layers_q;
        pending_apri_q      <= apri_q;
      end else if (copy_finish) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    load_row_wen_o = copy_active_q;
    load_row_waddr_o = {copy_ctx_q, copy_pair_q};
    load_row_even_o = '{
        rs: '0,
        ybar: stage_ybar_q[{copy_pair_q, 1'b0}],
        lc: stage_lc_q[{copy_pair_q, 1'b0}]
    };
    load_row_odd_o = '{
        rs: '0,
        ybar: stage_ybar_q[{copy_pair_q, 1'b1}],
        lc: stage_lc_q[{copy_pair_q, 1'b1}]
    };

    // Entries at and past the element's layer count meet zero symbols in the search, and their
    // staging flops hold an older tree's values or were never written. They are written as zero
    // so that a netlist simulation started from X does not spread them through the multipliers.
    for (int j = 0; j < RowSlots; j++) begin
      if (LayerCountW'(j + 1) < copy_layers_q) begin
        load_row_even_o.rs[j] = stage_rs[{copy_pair_q, 1'b0}][j];
        load_row_odd_o.rs[j]  = stage_rs[{copy_pair_q, 1'b1}][j];
      end
    end
  end

  // the block goes to the context in the first cycle of its copy
  // A copy starts at most two cycles after the element's last beat, and the next element's
  // a-priori words are written to the stage in the third cycle after that beat at the earliest, so
  // the stage still holds this element. An unflagged element writes zeros.
  assign load_apri_wen_o = copy_active_q && copy_pair_q == '0;
  assign load_apri_ctx_o = copy_ctx_q;

  always_comb begin
    load_apri_o = '0;
    for (int m = 0; m < MaxLayers; m++) begin
      if (copy_apri_q && LayerCountW'(m) < copy_layers_q) begin
        load_apri_o[(MaxLayers-1-m)*MaxBitsPerLayer+:MaxBitsPerLayer] = stage_apri_q[m];
      end
    end
  end

  assign load_tse_copy_done_o = copy_done_q;
  assign load_tse_copy_ctx_o  = copy_done_ctx_q;

endmodule

module spt_rstore_load
  import spt_pkg::*;
#(
    parameter int unsigned SlotAddrW = 8,
    parameter int unsigned SlotPairW = 3,
    parameter int unsigned VecAddrW  = 8,
    parameter int unsigned VecDataW  = 409
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush_i,

    input  logic                          cmd_valid_i,
    input  spt_tenant_t                   cmd_tenant_i,
    input  logic        [    EngineW-1:0] cmd_engine_i,
    input  logic        [   ContextW-1:0] cmd_ctx_i,
    input  logic        [       RobW-1:0] cmd_rob_i,
    input  logic        [   VecFifoW-1:0] cmd_entry_i,
    input  logic        [     RSlotW-1:0] cmd_slot_i,
    input  logic                          cmd_last_use_i,
    input  logic        [LayerCountW-1:0] cmd_layers_i,
    input  logic                          cmd_apri_i,
    output logic                          cmd_ready_o,

    output logic [          1:0] slot_rd_en_o,
    output logic [SlotAddrW-1:0] slot_rd_addr_o,
    input  logic [LoadDataW-1:0] slot_rd_data_i,
    output logic                 vec_rd_en_o,
    output logic [ VecAddrW-1:0] vec_rd_addr_o,
    input  logic [ VecDataW-1:0] vec_rd_data_i,
    output logic                 apri_rd_en_o,
    input  logic [    ApriW-1:0] apri_rd_data_i,

    output logic           load_valid_o,
    output spt_load_beat_t load_o,

    output logic                         slot_free_valid_o,
    output spt_tenant_t                  slot_free_tenant_o,
    output logic        [NumTenants-1:0] busy_o
);

  localparam int unsigned LanesPerWord = 5;
  localparam int unsigned LaneW = 2 * VecW;
  localparam int unsigned SlotHdrW = $bits(spt_slot_hdr_t);
  localparam int unsigned ElemW = $bits(spt_elem_id_t);

  typedef struct packed {
    spt_tenant_t         tenant;
    logic [EngineW-1:0]  engine;
    logic [ContextW-1:0] ctx;
    logic [RobW-1:0]     rob;
    logic [VecFifoW-1:0] entry;
    logic [RSlotW-1:0]   slot;
    logic                last_use;
    logic                apri;
  } load_cmd_t;

  typedef enum logic [2:0] {
    WordHeader   = 3'd0,
    WordSlot     = 3'd1,
    WordVecLow   = 3'd2,
    WordVecHigh  = 3'd3,
    WordApriLow  = 3'd4,
    WordApriHigh = 3'd5,
    WordZero     = 3'd6
  } word_kind_e;

  typedef struct packed {
    spt_tenant_t          tenant;
    logic [EngineW-1:0]   engine;
    logic [ContextW-1:0]  ctx;
    logic [RobW-1:0]      rob;
    logic                 last_use;
    logic                 apri;
    word_kind_e           lower;
    word_kind_e           upper;
    logic [LoadBeatW-1:0] beat;
    logic                 last;
  } load_step_t;

  // source of word index word of an element
  function automatic word_kind_e word_kind(
      logic [LoadBeatW-1:0] word, logic [LoadBeatW-1:0] slot_total,
      logic [LoadBeatW-1:0] load_total, logic [LoadBeatW-1:0] elem_total);
    if (word == '0) begin
      word_kind = WordHeader;
    end else if (word < slot_total) begin
      word_kind = WordSlot;
    end else if (word == slot_total) begin
      word_kind = WordVecLow;
    end else if (word < load_total) begin
      word_kind = WordVecHigh;
    end else if (word == load_total && word < elem_total) begin
      word_kind = WordApriLow;
    end else if (word < elem_total) begin
      word_kind = WordApriHigh;
    end else begin
      word_kind = WordZero;
    end
  endfunction

  load_cmd_t                            pend_q;
  logic                                 pend_valid_q;
  logic           [    LayerCountW-1:0] pend_layers_q;
  load_cmd_t                            cur_q;
  logic                                 cur_valid_q;
  logic           [      LoadBeatW-1:0] cur_step_q;
  logic           [      LoadBeatW-1:0] cur_total_q;
  logic           [      LoadBeatW-1:0] cur_slot_words_q;
  logic           [      LoadBeatW-1:0] cur_load_words_q;
  logic           [      LoadBeatW-1:0] cur_elem_words_q;
  logic                                 cur_last;
  logic                                 cur_live;
  logic                                 advance;
  logic                                 pend_hold;
  logic                                 pend_take;
  logic                                 pend_start;
  logic           [      LoadBeatW-1:0] lower_word;
  logic           [      LoadBeatW-1:0] upper_word;
  load_step_t                           step;
  logic                                 step_valid_s1;
  load_step_t                           step_s1;
  logic           [       VecDataW-1:0] vec_hold_q;
  logic           [       VecDataW-1:0] vec_data;
  logic           [          ApriW-1:0] apri_hold_q;
  logic                                 load_valid_q;
  spt_load_beat_t                       load_q;
  spt_tenant_t                          load_tenant_q;
  logic                                 load_last_use_q;
  logic           [LaneW*MaxLayers-1:0] vec_lanes;
  logic           [      SlotDataW-1:0] vec_low;
  logic           [      SlotDataW-1:0] vec_high;
  spt_load_hdr_t                        hdr;

  // pending command and active element
  assign cur_last = cur_step_q == cur_total_q - 1'b1;
  assign cur_live = cur_valid_q && !flush_i[cur_q.tenant];
  assign advance = !cur_valid_q || cur_last || !cur_live;

  // A pending element for the engine that takes the last beat now waits one cycle, because that
  // engine's row copy still reads the staging registers that the next header beat overwrites.
  assign pend_hold = cur_live && cur_last && pend_q.engine == cur_q.engine;
  assign pend_start = pend_valid_q && advance && !pend_hold && !flush_i[pend_q.tenant];
  assign pend_take = pend_start || (pend_valid_q && flush_i[pend_q.tenant]);
  assign cmd_ready_o = !pend_valid_q || pend_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      cur_valid_q  <= 1'b0;
      cur_step_q   <= '0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        pend_valid_q <= 1'b1;
      end else if (pend_take) begin
        pend_valid_q <= 1'b0;
      end
      if (advance) begin
        cur_valid_q <= pend_start;
        cur_step_q  <= '0;
      end else begin
        cur_step_q <= cur_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid_i && cmd_ready_o) begin
      pend_q.tenant   <= cmd_tenant_i;
      pend_q.engine   <= cmd_engine_i;
      pend_q.ctx      <= cmd_ctx_i;
      pend_q.rob      <= cmd_rob_i;
      pend_q.entry    <= cmd_entry_i;
      pend_q.slot     <= cmd_slot_i;
      pend_q.last_use <= cmd_last_use_i;
      pend_q.apri     <= cmd_apri_i;
      pend_layers_q   <= cmd_layers_i;
    end
    if (pend_start) begin
      cur_q            <= pend_q;
      cur_total_q      <= elem_load_beats(pend_layers_q, pend_q.apri);
      cur_slot_words_q <= slot_words(pend_layers_q);
      cur_load_words_q <= load_words(pend_layers_q);
      cur_elem_words_q <= elem_load_words(pend_layers_q, pend_q.apri);
    end
  end

  // ram reads of the current beat, word 2b from bank 0 and word 2b + 1 from bank 1
  always_comb begin
    logic [TenantW+RSlotW-1:0] record;
    record = {cur_q.tenant, cur_q.slot};
    lower_word = {cur_step_q[LoadBeatW-2:0], 1'b0};
    upper_word = {cur_step_q[LoadBeatW-2:0], 1'b1};
    slot_rd_en_o[0] = cur_live && lower_word < cur_slot_words_q;
    slot_rd_en_o[1] = cur_live && upper_word < cur_slot_words_q;
    slot_rd_addr_o = {record, cur_step_q[SlotPairW-1:0]};
    vec_rd_en_o = cur_live && cur_step_q == '0;
    vec_rd_addr_o = {cur_q.tenant, cur_q.entry};
    apri_rd_en_o = vec_rd_en_o && cur_q.apri;
    step.tenant = cur_q.tenant;
    step.engine = cur_q.engine;
    step.ctx = cur_q.ctx;
    step.rob = cur_q.rob;
    step.last_use = cur_q.last_use;
    step.apri = cur_q.apri;
    step.beat = cur_step_q;
    step.last = cur_last;
    step.lower = word_kind(lower_word, cur_slot_words_q, cur_load_words_q, cur_elem_words_q);
    step.upper = word_kind(upper_word, cur_slot_words_q, cur_load_words_q, cur_elem_words_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
    end else begin
      step_valid_s1 <= cur_live;
    end
  end

  always_ff @(posedge clk) begin
    if (cur_live) begin
      step_s1 <= step;
    end
  end

  // beat formatting
  assign vec_data  = step_s1.lower == WordHeader ? vec_rd_data_i : vec_hold_q;
  assign vec_lanes = vec_data[LaneW*MaxLayers-1:0];
  assign vec_low   = SlotDataW'(vec_lanes[LaneW*LanesPerWord-1:0]);
  assign vec_high  = SlotDataW'(vec_lanes[LaneW*MaxLayers-1:LaneW*LanesPerWord]);

  always_comb begin
    hdr.tenant = step_s1.tenant;
    hdr.elem = spt_elem_id_t'(vec_data[VecDataW-1-:ElemW]);
    hdr.rob = step_s1.rob;
    hdr.job = spt_slot_hdr_t'(slot_rd_data_i[SlotHdrW-1:0]);
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1 && step_s1.lower == WordHeader) begin
      vec_hold_q <= vec_rd_data_i;
    end
  end

  // the a-priori words follow every vector word, so they never share the header beat
  always_ff @(posedge clk) begin
    if (step_valid_s1 && step_s1.lower == WordHeader && step_s1.apri) begin
      apri_hold_q <= apri_rd_data_i;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_s1) begin
      load_q.engine   <= step_s1.engine;
      load_q.ctx      <= step_s1.ctx;
      load_q.beat     <= step_s1.beat;
      load_q.last     <= step_s1.last;
      load_tenant_q   <= step_s1.tenant;
      load_last_use_q <= step_s1.last_use;
      unique case (step_s1.lower)
        WordHeader:   load_q.data[SlotDataW-1:0] <= SlotDataW'(hdr);
        WordSlot:     load_q.data[SlotDataW-1:0] <= slot_rd_data_i[SlotDataW-1:0];
        WordVecLow:   load_q.data[SlotDataW-1:0] <= vec_low;
        WordVecHigh:  load_q.data[SlotDataW-1:0] <= vec_high;
        WordApriLow:  load_q.data[SlotDataW-1:0] <= apri_hold_q[SlotDataW-1:0];
        WordApriHigh: load_q.data[SlotDataW-1:0] <= apri_hold_q[ApriW-1:SlotDataW];
        default:      load_q.data[SlotDataW-1:0] <= '0;
      endcase
      unique case (step_s1.upper)
        WordSlot:     load_q.data[LoadDataW-1:SlotDataW] <= slot_rd_data_i[LoadDataW-1:SlotDataW];
        WordVecLow:   load_q.data[LoadDataW-1:SlotDataW] <= vec_low;
        WordVecHigh:  load_q.data[LoadDataW-1:SlotDataW] <= vec_high;
        WordApriLow:  load_q.data[LoadDataW-1:SlotDataW] <= apri_hold_q[SlotDataW-1:0];
        WordApriHigh: load_q.data[LoadDataW-1:SlotDataW] <= apri_hold_q[ApriW-1:SlotDataW];
        default:      load_q.data[LoadDataW-1:SlotDataW] <= '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= step_valid_s1 && !flush_i[step_s1.tenant];
    end
  end

  // beats of a tenant entering reset are cut at once
  assign load_valid_o = load_valid_q && !flush_i[load_tenant_q];
  assign load_o = load_q;

  assign slot_free_valid_o = load_valid_o && load_q.last && load_last_use_q;
  assign slot_free_tenant_o = load_tenant_q;

  always_comb begin
    busy_o = '0;
    if (pend_valid_q) begin
      busy_o[pend_q.tenant] = 1'b1;
    end
    if (cur_valid_q) begin
      busy_o[cur_q.tenant] = 1'b1;
    end
    if (step_valid_s1) begin
      busy_o[step_s1.tenant] = 1'b1;
    end
    if (load_valid_q) begin
      busy_o[load_tenant_q] = 1'b1;
    end
  end

endmodule

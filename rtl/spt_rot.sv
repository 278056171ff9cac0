module spt_rot
  import spt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the rotation reads only the weights and the flush bits
    input spt_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic                            qrd_rot_q_wr_en_i,
    input  spt_tenant_t                     qrd_rot_q_wr_tenant_i,
    input  logic           [     QBufW-1:0] qrd_rot_q_wr_buf_i,
    input  logic           [    LayerW-1:0] qrd_rot_q_wr_col_i,
    input  spt_cplx16_t    [  NumPorts-1:0] qrd_rot_q_wr_data_i,
    input  logic                            qrd_rot_q_commit_i,
    input  spt_tenant_t                     qrd_rot_q_commit_tenant_i,
    input  spt_qbuf_meta_t                  qrd_rot_q_commit_meta_i,
    output logic           [NumTenants-1:0] rot_qrd_qbuf_free_o,

    input  logic          [NumTenants-1:0] ing_rot_elem_valid_i,
    input  spt_ing_elem_t [NumTenants-1:0] ing_rot_elem_i,
    output logic                           rot_ing_ant_rd_en_o,
    output spt_tenant_t                    rot_ing_ant_rd_tenant_o,
    output logic          [           1:0] rot_ing_ant_rd_beat_o,
    input  logic          [  AntDataW-1:0] ing_rot_ant_rd_data_i,
    input  logic          [     ApriW-1:0] ing_rot_apri_rd_data_i,
    output logic          [NumTenants-1:0] rot_ing_elem_pop_o,
    input  spt_tag_t      [NumTenants-1:0] ing_rot_done_tag_i,

    output logic                            rot_sto_vec_valid_o,
    output spt_tenant_t                     rot_sto_vec_tenant_o,
    output spt_vec_entry_t                  rot_sto_vec_entry_o,
    output logic           [     ApriW-1:0] rot_sto_vec_apri_o,
    input  logic           [NumTenants-1:0] sto_vec_pop_i,

    output logic [NumTenants-1:0] rot_csr_flush_done_o
);

  // the four buffers of a tenant fill its two buffer address bits
  localparam int unsigned QAddrW = TenantW + QBufW + LayerW;
  localparam int unsigned QDataW = NumPorts * $bits(spt_cplx16_t);
  localparam int unsigned CreditW = VecFifoW + 1;
  localparam int unsigned TokenDepth = 4;
  localparam int unsigned TokenPtrW = 2;
  localparam int unsigned InflightW = 4;
  localparam int unsigned ChargeW = LayerCountW;
  localparam int unsigned RotQuantum = 32;
  localparam int unsigned YBuffers = 2;
  localparam int unsigned LastBeat = AntBeatsPerElem - 1;
  localparam logic [LayerCountW-1:0] MinCharge = LayerCountW'(AntBeatsPerElem);
  localparam int unsigned ApriDepth = 4;
  localparam int unsigned ApriPtrW = 2;

  typedef enum logic [1:0] {
    QbufEmpty    = 2'd0,
    QbufFull     = 2'd1,
    QbufConsumed = 2'd2
  } qbuf_state_e;

  typedef struct packed {
    spt_vec_kind_e          kind;
    spt_tenant_t            tenant;
    logic [QBufW-1:0]       qbuf;
    logic                   ybuf;
    logic [LayerCountW-1:0] layers;
    logic [RSlotW-1:0]      slot;
    logic                   free_qbuf;
    spt_elem_id_t           elem;
  } rot_token_t;

  typedef struct packed {
    spt_vec_kind_e     kind;
    spt_tenant_t       tenant;
    logic [RSlotW-1:0] slot;
    logic              last_use;
    spt_elem_id_t      elem;
    logic [LayerW-1:0] col;
    logic              first;
    logic              last;
  } rot_step_t;

  localparam int unsigned StepW = $bits(rot_step_t);

  // per-tenant state
  qbuf_state_e    [NumTenants-1:0][ QBuffers-1:0] qbuf_state_q;
  spt_qbuf_meta_t [NumTenants-1:0][ QBuffers-1:0] qbuf_meta_q;
  logic           [NumTenants-1:0][    QBufW-1:0] qbuf_wptr_q;
  logic           [NumTenants-1:0][    QBufW-1:0] qbuf_dptr_q;
  logic           [NumTenants-1:0][    QBufW-1:0] qbuf_fptr_q;
  logic           [NumTenants-1:0][  CreditW-1:0] credit_q;
  logic           [NumTenants-1:0][InflightW-1:0] inflight_q;
  logic           [NumTenants-1:0]                flush_done_q;

  // element decision
  spt_qbuf_meta_t [NumTenants-1:0]                head_meta;
  logic           [NumTenants-1:0]                head_stale;
  logic           [NumTenants-1:0]                head_done;
  logic           [NumTenants-1:0]                head_match;
  logic           [NumTenants-1:0]                want_release;
  logic           [NumTenants-1:0]                want_load;
  logic           [NumTenants-1:0][  ChargeW-1:0] layer_charge;
  logic           [NumTenants-1:0]                charge_one;
  rot_token_t     [NumTenants-1:0]                tenant_token;
  logic                                           gnt_valid;
  spt_tenant_t                                    gnt_tenant;
  logic                                           decide;
  logic                                           decide_load;
  logic           [NumTenants-1:0]                decide_onehot;
  logic           [NumTenants-1:0]                consume_qbuf;
  rot_token_t                                     decide_token;

  // antenna load
  logic                                           load_active_q;
  logic           [           1:0]                load_beat_q;
  spt_tenant_t                                    load_tenant_q;
  logic                                           load_ybuf_q;
  logic                                           load_ahead;
  logic                                           load_bus_free;
  logic           [NumTenants-1:0]                load_hold;
  logic                                           ant_valid_s1;
  logic           [           1:0]                ant_beat_s1;
  logic                                           ant_ybuf_s1;
  spt_cplx16_t    [  YBuffers-1:0][ NumPorts-1:0] ybuf_q;
  logic           [  YBuffers-1:0]                ybuf_busy_q;
  logic           [  YBuffers-1:0]                ybuf_loaded_q;
  logic           [  YBuffers-1:0]                ybuf_ready;
  logic           [  YBuffers-1:0]                ybuf_release_q;
  logic           [  YBuffers-1:0]                ybuf_release_next;
  logic                                           ybuf_free;
  logic                                           ybuf_alloc_q;

  // token queue
  rot_token_t     [TokenDepth-1:0]                token_q;
  logic           [ TokenPtrW-1:0]                token_wptr_q;
  logic           [ TokenPtrW-1:0]                token_rptr_q;
  logic           [   TokenPtrW:0]                token_count_q;
  logic                                           token_space;
  rot_token_t                                     token_head;
  logic                                           token_head_ready;
  logic                                           token_pop;

  // step sequencer
  logic                                           step_valid_q;
  rot_token_t                                     step_token_q;
  logic           [    LayerW-1:0]                step_col_q;
  logic                                           step_last_q;
  logic                                           step_last_next;
  logic                                           step_free;
  rot_step_t                                      step;
  logic                                           q_rd_en;
  logic           [    QAddrW-1:0]                q_rd_addr;
  logic           [    QDataW-1:0]                q_rd_data;
  logic                                           step_valid_s1;
  rot_step_t                                      step_s1;
  logic                                           step_ybuf_s1;
  logic                                           mac_valid;
  logic           [     StepW-1:0]                mac_ctrl;
  rot_step_t                                      mac_step;
  spt_cplx24_t                                    mac_ybar;

  // output collector
  logic           [ MaxLayers-1:0][   2*VecW-1:0] vec_acc_q;
  logic           [ MaxLayers-1:0][   2*VecW-1:0] vec_merged;
  logic                                           emit;
  logic           [NumTenants-1:0]                retire;
  logic                                           vec_valid_q;
  spt_tenant_t                                    vec_tenant_q;
  spt_vec_entry_t                                 vec_entry_q;
  logic           [NumTenants-1:0]                qbuf_free_q;

  // a-priori blocks from the beat-0 read to the vector write
  logic           [ ApriDepth-1:0][    ApriW-1:0] apri_q;
  logic           [  ApriPtrW-1:0]                apri_wptr_q;
  logic           [  ApriPtrW-1:0]                apri_rptr_q;
  logic                                           apri_capture;
  logic                                           apri_pop_q;

  // q buffer
  spt_rot_qbuf #(
      .AddrW(QAddrW),
      .Width(QDataW)
  ) u_qbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en_i  (qrd_rot_q_wr_en_i && !cfg_i.tenant_flush[qrd_rot_q_wr_tenant_i]),
      .wr_addr_i({qrd_rot_q_wr_tenant_i, qrd_rot_q_wr_buf_i, qrd_rot_q_wr_col_i}),
      .wr_data_i(qrd_rot_q_wr_data_i),
      .rd_en_i  (q_rd_en),
      .rd_addr_i(q_rd_addr),
      .rd_data_o(q_rd_data)
  );

  // head classification against the oldest q buffer
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      head_meta[t] = qbuf_meta_q[t][qbuf_dptr_q[t]];
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      spt_tag_t tag_diff;
      spt_tag_t done_diff;
      logic     full;
      logic     same_tag;
      logic     idle_tenant;
      full = qbuf_state_q[t][qbuf_dptr_q[t]] == QbufFull;
      tag_diff = ing_rot_elem_i[t].elem.tag - head_meta[t].tag;
      same_tag = tag_diff == '0;
      head_stale[t] = full && ((!same_tag && !tag_diff[TagW-1]) ||
                               (same_tag && head_meta[t].group < ing_rot_elem_i[t].group));
      head_match[t] = full && same_tag && head_meta[t].group == ing_rot_elem_i[t].group;

      // a job cut inside a group, or with groups past its last element, has no newer element to
      // retire its buffers, so they are also freed once the ingress has passed its last element
      done_diff = ing_rot_done_tag_i[t] - head_meta[t].tag;
      head_done[t] = full && done_diff != '0 && !done_diff[TagW-1];

      idle_tenant = !(load_active_q && load_tenant_q == spt_tenant_t'(t));
      want_release[t] = ((ing_rot_elem_valid_i[t] && head_stale[t]) || head_done[t]) &&
          credit_q[t] != '0 && !cfg_i.tenant_flush[t] && idle_tenant && token_space;
      want_load[t] = ing_rot_elem_valid_i[t] && head_match[t] && credit_q[t] != '0 &&
          !cfg_i.tenant_flush[t] && idle_tenant && load_bus_free && ybuf_free && token_space;

      // a release costs one, a load its layers but at least the antenna beats
      charge_one[t] = head_stale[t] || head_done[t];
      layer_charge[t] = head_meta[t].layers < MinCharge ? MinCharge : head_meta[t].layers;
    end
  end

  spt_rot_arb #(
      .Quantum(RotQuantum),
      .ChargeW(ChargeW)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush_i       (cfg_i.tenant_flush),
      .weight_i      (cfg_i.weight),
      .req_i         (want_release | want_load),
      .hold_i        (load_hold),
      .layer_charge_i(layer_charge),
      .charge_one_i  (charge_one),
      .gnt_valid_o   (gnt_valid),
      .gnt_tenant_o  (gnt_tenant)
  );

  // token of each tenant, then of the granted one
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      tenant_token[t].kind = want_load[t] ? VecKindVector : VecKindRelease;
      tenant_token[t].tenant = spt_tenant_t'(t);
      tenant_token[t].qbuf = qbuf_dptr_q[t];
      tenant_token[t].ybuf = ybuf_alloc_q;
      tenant_token[t].layers = head_meta[t].layers;
      tenant_token[t].slot = head_meta[t].slot;
      tenant_token[t].free_qbuf = !want_load[t] || ing_rot_elem_i[t].last_of_group;

      // a load needs head_match, so the element tag equals the head tag in both kinds
      tenant_token[t].elem.tag = head_meta[t].tag;
      tenant_token[t].elem.index = want_load[t] ? ing_rot_elem_i[t].elem.index : '0;
      tenant_token[t].elem.last_of_job = want_load[t] && ing_rot_elem_i[t].elem.last_of_job;
    end
  end

  always_comb begin
    decide = gnt_valid;
    decide_load = gnt_valid && want_load[gnt_tenant];
    decide_onehot = '0;
    decide_onehot[gnt_tenant] = gnt_valid;
    decide_token = tenant_token[gnt_tenant];
    consume_qbuf = decide_token.free_qbuf ? decide_onehot : '0;
  end

  // antenna reads come from flops. between loads, beat 0 of the last loaded tenant's shown element
  // is read ahead in every cycle, so a grant to that tenant in the same cycle takes it and the
  // tenant's next element still starts four cycles after the last one. a grant to another tenant
  // reads its beats in the four cycles after the grant.
  assign load_bus_free = !load_active_q || load_beat_q == 2'(LastBeat);
  assign load_ahead = !load_active_q && gnt_tenant == load_tenant_q;

  // the loading tenant shows its next element only after the pop, so it keeps its turn meanwhile
  always_comb begin
    load_hold = '0;
    load_hold[load_tenant_q] = load_active_q;
  end

  always_comb begin
    rot_ing_ant_rd_tenant_o = load_tenant_q;
    rot_ing_ant_rd_beat_o = load_beat_q;
    rot_ing_ant_rd_en_o = (load_active_q || ing_rot_elem_valid_i[load_tenant_q]) &&
        !cfg_i.tenant_flush[load_tenant_q];
    rot_ing_elem_pop_o = '0;
    rot_ing_elem_pop_o[load_tenant_q] = load_active_q && load_beat_q == 2'(LastBeat) &&
        !cfg_i.tenant_flush[load_tenant_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q <= 1'b0;
      load_beat_q   <= '0;
      load_tenant_q <= '0;
      load_ybuf_q   <= 1'b0;
      ant_valid_s1  <= 1'b0;
      ant_beat_s1   <= '0;
      ant_ybuf_s1   <= 1'b0;
    end else begin
      if (decide_load) begin
        load_active_q <= 1'b1;
        load_beat_q   <= load_ahead ? 2'd1 : 2'd0;
        load_tenant_q <= gnt_tenant;
        load_ybuf_q   <= ybuf_alloc_q;
      end else if (load_active_q) begin
        load_beat_q <= load_beat_q + 2'd1;
        if (load_beat_q == 2'(LastBeat)) begin
          load_active_q <= 1'b0;
        end
      end
      ant_valid_s1 <= (decide_load && load_ahead) || load_active_q;
      ant_beat_s1  <= load_active_q ? load_beat_q : 2'd0;
      ant_ybuf_s1  <= load_active_q ? load_ybuf_q : ybuf_alloc_q;
    end
  end

  // y double buffer
  always_ff @(posedge clk) begin
    if (ant_valid_s1) begin
      for (int unsigned port = 0; port < PortsPerAntBeat; port++) begin
        ybuf_q[ant_ybuf_s1][PortsPerAntBeat*ant_beat_s1+port] <= ing_rot_ant_rd_data_i[32*port+:32];
      end
    end
  end

  // a buffer is reused from the cycle of its last step, because that step reads it one cycle
  // later and the first new beat lands a cycle after that. its steps may start in the cycle of
  // the last beat read for the same reason.
  always_comb begin
    ybuf_free  = !ybuf_busy_q[ybuf_alloc_q] || ybuf_release_q[ybuf_alloc_q];
    ybuf_ready = ybuf_loaded_q;
    if (load_active_q && load_beat_q == 2'(LastBeat)) begin
      ybuf_ready[load_ybuf_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ybuf_busy_q   <= '0;
      ybuf_loaded_q <= '0;
      ybuf_alloc_q  <= 1'b0;
    end else begin
      for (int unsigned buffer = 0; buffer < YBuffers; buffer++) begin
        if (ybuf_release_q[buffer]) begin
          ybuf_busy_q[buffer]   <= 1'b0;
          ybuf_loaded_q[buffer] <= 1'b0;
        end
        if (load_active_q && load_beat_q == 2'(LastBeat) && load_ybuf_q == buffer[0]) begin
          ybuf_loaded_q[buffer] <= 1'b1;
        end
        if (decide_load && ybuf_alloc_q == buffer[0]) begin
          ybuf_busy_q[buffer] <= 1'b1;
        end
      end
      if (decide_load) begin
        ybuf_alloc_q <= !ybuf_alloc_q;
      end
    end
  end

  // token queue
  assign token_space = token_count_q < (TokenPtrW + 1)'(TokenDepth);
  assign token_head = token_q[token_rptr_q];
  assign token_head_ready = token_count_q != '0 &&
      (token_head.kind == VecKindRelease || ybuf_ready[token_head.ybuf]);

  always_ff @(posedge clk) begin
    if (decide) begin
      token_q[token_wptr_q] <= decide_token;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_wptr_q  <= '0;
      token_rptr_q  <= '0;
      token_count_q <= '0;
    end else begin
      if (decide) begin
        token_wptr_q <= token_wptr_q + 1'b1;
      end
      if (token_pop) begin
        token_rptr_q <= token_rptr_q + 1'b1;
      end
      token_count_q <= token_count_q + (TokenPtrW + 1)'(decide) - (TokenPtrW + 1)'(token_pop);
    end
  end

  // step sequencer, one q column a cycle. the last-step flag and the y buffer release are
  // registered from the step before, to keep the column compare off the decision path.
  assign step_free = step_valid_q && step_last_q && step_token_q.free_qbuf;
  assign token_pop = token_head_ready && (!step_valid_q || step_last_q);

  always_comb begin
    ybuf_release_next = '0;
    if (step_valid_q && !step_last_q) begin
      step_last_next = step_col_q == LayerW'(step_token_q.layers - 2'd2);
      ybuf_release_next[step_token_q.ybuf] = step_last_next;
    end else begin
      step_last_next = token_head.kind == VecKindRelease || token_head.layers == LayerCountW'(1);
      ybuf_release_next[token_head.ybuf] = token_pop && token_head.kind == VecKindVector &&
          token_head.layers == LayerCountW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q   <= 1'b0;
      step_col_q     <= '0;
      step_last_q    <= 1'b0;
      ybuf_release_q <= '0;
    end else begin
      if (!step_valid_q || step_last_q) begin
        step_valid_q <= token_pop;
        step_col_q   <= '0;
      end else begin
        step_col_q <= step_col_q + 1'b1;
      end
      step_last_q    <= step_last_next;
      ybuf_release_q <= ybuf_release_next;
    end
  end

  always_ff @(posedge clk) begin
    if (token_pop) begin
      step_token_q <= token_head;
    end
  end

  always_comb begin
    step.kind = step_token_q.kind;
    step.tenant = step_token_q.tenant;
    step.slot = step_token_q.slot;
    step.last_use = step_token_q.free_qbuf;
    step.elem = step_token_q.elem;
    step.col = step_col_q;
    step.first = step_col_q == '0;
    step.last = step_last_q;
    q_rd_en = step_valid_q && step_token_q.kind == VecKindVector;
    q_rd_addr = {step_token_q.tenant, step_token_q.qbuf, step_col_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_s1 <= 1'b0;
    end else begin
      step_valid_s1 <= step_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_q) begin
      step_s1      <= step;
      step_ybuf_s1 <= step_token_q.ybuf;
    end
  end

  spt_rot_mac #(
      .CtrlW(StepW)
  ) u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (step_valid_s1),
      .in_ctrl_i  (step_s1),
      .in_q_i     (q_rd_data),
      .in_y_i     (ybuf_q[step_ybuf_s1]),
      .out_valid_o(mac_valid),
      .out_ctrl_o (mac_ctrl),
      .out_ybar_o (mac_ybar)
  );

  assign mac_step = rot_step_t'(mac_ctrl);

  // vector assembly, lanes above the layer count read zero
  always_comb begin
    for (int unsigned layer = 0; layer < MaxLayers; layer++) begin
      if (mac_step.col == LayerW'(layer)) begin
        vec_merged[layer] = mac_ybar;
      end else if (mac_step.first) begin
        vec_merged[layer] = '0;
      end else begin
        vec_merged[layer] = vec_acc_q[layer];
      end
    end
    emit = mac_valid && mac_step.last;
    retire = '0;
    retire[mac_step.tenant] = emit;
  end

  always_ff @(posedge clk) begin
    if (mac_valid) begin
      vec_acc_q <= vec_merged;
    end
    if (emit) begin
      vec_tenant_q <= mac_step.tenant;
      vec_entry_q.kind <= mac_step.kind;
      vec_entry_q.slot <= mac_step.slot;
      vec_entry_q.slot_last_use <= mac_step.last_use;
      vec_entry_q.elem <= mac_step.elem;
      vec_entry_q.vec <= mac_step.kind == VecKindVector ? vec_merged : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
      qbuf_free_q <= '0;
    end else begin
      vec_valid_q <= emit && !cfg_i.tenant_flush[mac_step.tenant];
      qbuf_free_q <= '0;
      if (step_free && !cfg_i.tenant_flush[step_token_q.tenant]) begin
        qbuf_free_q[step_token_q.tenant] <= 1'b1;
      end
    end
  end

  // Blocks leave in load order, each with the store write of its vector entry. Four places are
  // enough, because the second load after an element reuses its y buffer and reads beat 0 no
  // earlier than the element's last column step.
  assign apri_capture = ant_valid_s1 && ant_beat_s1 == '0;

  always_ff @(posedge clk) begin
    if (apri_capture) begin
      apri_q[apri_wptr_q] <= ing_rot_apri_rd_data_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apri_wptr_q <= '0;
      apri_rptr_q <= '0;
      apri_pop_q  <= 1'b0;
    end else begin
      if (apri_capture) begin
        apri_wptr_q <= apri_wptr_q + 1'b1;
      end
      if (apri_pop_q) begin
        apri_rptr_q <= apri_rptr_q + 1'b1;
      end
      apri_pop_q <= emit && mac_step.kind == VecKindVector;
    end
  end

  assign rot_sto_vec_valid_o  = vec_valid_q;
  assign rot_sto_vec_tenant_o = vec_tenant_q;
  assign rot_sto_vec_entry_o  = vec_entry_q;
  assign rot_sto_vec_apri_o   = apri_pop_q ? apri_q[apri_rptr_q] : '0;
  assign rot_qrd_qbuf_free_o  = qbuf_free_q;

  // q buffer ring, credits and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        qbuf_state_q[t] <= {QBuffers{QbufEmpty}};
        credit_q[t]     <= CreditW'(VecFifoDepth);
      end
      qbuf_wptr_q  <= '0;
      qbuf_dptr_q  <= '0;
      qbuf_fptr_q  <= '0;
      inflight_q   <= '0;
      flush_done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (cfg_i.tenant_flush[t]) begin
          qbuf_state_q[t] <= {QBuffers{QbufEmpty}};
          qbuf_wptr_q[t]  <= '0;
          qbuf_dptr_q[t]  <= '0;
          qbuf_fptr_q[t]  <= '0;
          credit_q[t]     <= CreditW'(VecFifoDepth);
        end else begin
          if (qrd_rot_q_commit_i && qrd_rot_q_commit_tenant_i == spt_tenant_t'(t)) begin
            qbuf_state_q[t][qbuf_wptr_q[t]] <= QbufFull;
            qbuf_wptr_q[t] <= next_qbuf(qbuf_wptr_q[t]);
          end
          if (consume_qbuf[t]) begin
            qbuf_state_q[t][qbuf_dptr_q[t]] <= QbufConsumed;
            qbuf_dptr_q[t] <= next_qbuf(qbuf_dptr_q[t]);
          end
          if (step_free && step_token_q.tenant == spt_tenant_t'(t)) begin
            qbuf_state_q[t][qbuf_fptr_q[t]] <= QbufEmpty;
            qbuf_fptr_q[t] <= next_qbuf(qbuf_fptr_q[t]);
          end
          credit_q[t] <= credit_q[t] - CreditW'(decide_onehot[t]) + CreditW'(sto_vec_pop_i[t]);
        end
        inflight_q[t]   <= inflight_q[t] + InflightW'(decide_onehot[t]) - InflightW'(retire[t]);
        flush_done_q[t] <= cfg_i.tenant_flush[t] && inflight_q[t] == '0 && !decide_onehot[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qrd_rot_q_commit_i) begin
      qbuf_meta_q[qrd_rot_q_commit_tenant_i][qbuf_wptr_q[qrd_rot_q_commit_tenant_i]] <=
          qrd_rot_q_commit_meta_i;
    end
  end

  assign rot_csr_flush_done_o = flush_done_q;

endmodule

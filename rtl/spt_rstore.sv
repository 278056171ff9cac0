module spt_rstore
  import spt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // the store reads only the flush bits
    input spt_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic                                        fe_sto_slot_wr_en_i,
    input  spt_tenant_t                                 fe_sto_slot_wr_tenant_i,
    input  logic           [    RSlotW-1:0]             fe_sto_slot_wr_slot_i,
    input  logic           [           3:0]             fe_sto_slot_wr_beat_i,
    input  logic           [ SlotDataW-1:0]             fe_sto_slot_wr_data_i,
    input  logic                                        fe_sto_slot_commit_i,
    input  spt_tenant_t                                 fe_sto_slot_commit_tenant_i,
    input  spt_slot_meta_t                              fe_sto_slot_commit_meta_i,
    output logic           [NumTenants-1:0]             sto_slot_avail_o,
    output logic           [NumTenants-1:0][RSlotW-1:0] sto_slot_next_o,

    input  logic                            fe_sto_vec_valid_i,
    input  spt_tenant_t                     fe_sto_vec_tenant_i,
    input  spt_vec_entry_t                  fe_sto_vec_entry_i,
    input  logic           [     ApriW-1:0] fe_sto_vec_apri_i,
    output logic           [NumTenants-1:0] sto_vec_pop_o,

    output logic           [NumTenants-1:0] sto_sch_head_valid_o,
    output spt_slot_meta_t [NumTenants-1:0] sto_sch_head_meta_o,
    input  logic                            sch_sto_issue_valid_i,
    input  spt_tenant_t                     sch_sto_issue_tenant_i,
    input  logic           [   EngineW-1:0] sch_sto_issue_engine_i,
    input  logic           [  ContextW-1:0] sch_sto_issue_ctx_i,
    input  logic           [      RobW-1:0] sch_sto_issue_rob_i,
    output logic                            sto_sch_issue_ready_o,

    output logic           sto_eng_load_valid_o,
    output spt_load_beat_t sto_eng_load_o,

    output logic [NumTenants-1:0] sto_csr_flush_done_o
);

  localparam int unsigned SlotPairW = 3;
  localparam int unsigned SlotDepth = NumTenants * RSlots * (1 << SlotPairW);
  localparam int unsigned SlotAddrW = $clog2(SlotDepth);
  localparam int unsigned VecDepth = NumTenants * VecFifoDepth;
  localparam int unsigned VecAddrW = TenantW + VecFifoW;
  localparam int unsigned ElemW = $bits(spt_elem_id_t);
  localparam int unsigned LanesW = MaxLayers * 2 * VecW;
  localparam int unsigned VecDataW = ElemW + LanesW;
  localparam int unsigned SlotCountW = RSlotW + 1;

  // queue entry fields kept in flops for the head decision
  typedef struct packed {
    spt_vec_kind_e     kind;
    logic [RSlotW-1:0] slot;
    logic              last_use;
  } vec_side_t;

  // vector queues
  vec_side_t      [NumTenants-1:0][VecFifoDepth-1:0] side_q;
  logic           [NumTenants-1:0][    VecFifoW-1:0] vq_wptr_q;
  logic           [NumTenants-1:0][    VecFifoW-1:0] vq_rptr_q;
  logic           [NumTenants-1:0][      VecFifoW:0] vq_count_q;
  logic           [NumTenants-1:0]                   vq_pop;
  spt_tenant_t                                       vec_read_tenant;
  logic           [NumTenants-1:0]                   vec_credit;
  logic           [NumTenants-1:0]                   vec_credit_q;
  vec_side_t      [NumTenants-1:0]                   head_side;
  logic                                              vec_push_q;
  spt_tenant_t                                       vec_push_tenant_q;
  logic           [  VecFifoW-1:0]                   vec_push_index_q;
  vec_side_t                                         vec_push_side_q;
  logic           [  VecDataW-1:0]                   vec_push_data_q;
  logic           [     ApriW-1:0]                   vec_push_apri_q;

  // r slots
  spt_slot_meta_t [NumTenants-1:0][      RSlots-1:0] slot_meta_q;
  logic           [NumTenants-1:0][      RSlotW-1:0] slot_wptr_q;
  logic           [NumTenants-1:0][      RSlotW-1:0] slot_rptr_q;
  logic           [NumTenants-1:0][  SlotCountW-1:0] slot_count_q;
  logic           [NumTenants-1:0]                   slot_free;
  logic           [NumTenants-1:0]                   slot_commit;
  logic                                              meta_wr_q;
  spt_tenant_t                                       meta_wr_tenant_q;
  logic           [    RSlotW-1:0]                   meta_wr_slot_q;
  spt_slot_meta_t                                    meta_wr_data_q;

  // head, release and issue
  logic           [NumTenants-1:0]                   head_valid;
  logic           [NumTenants-1:0]                   release_take;
  logic                                              issue_take;
  logic                                              cmd_ready;
  logic           [NumTenants-1:0]                   load_busy;
  logic                                              load_free_valid;
  spt_tenant_t                                       load_free_tenant;
  logic           [NumTenants-1:0]                   flush_done_q;

  // ram ports
  logic           [           1:0]                   slot_wen;
  logic           [ SlotAddrW-1:0]                   slot_waddr;
  logic           [           1:0]                   slot_ren;
  logic           [ SlotAddrW-1:0]                   slot_raddr;
  logic           [ LoadDataW-1:0]                   slot_rdata;
  logic                                              vec_wen;
  logic           [  VecAddrW-1:0]                   vec_waddr;
  logic                                              vec_ren;
  logic           [  VecAddrW-1:0]                   vec_raddr;
  logic           [  VecDataW-1:0]                   vec_rdata;
  logic                                              apri_ren;
  logic           [     ApriW-1:0]                   apri_rdata;

  // r slot records, even words in bank 0 and odd words in bank 1
  always_comb begin
    logic write;
    write = fe_sto_slot_wr_en_i && !cfg_i.tenant_flush[fe_sto_slot_wr_tenant_i];
    slot_wen[0] = write && !fe_sto_slot_wr_beat_i[0];
    slot_wen[1] = write && fe_sto_slot_wr_beat_i[0];
    slot_waddr = {fe_sto_slot_wr_tenant_i, fe_sto_slot_wr_slot_i, fe_sto_slot_wr_beat_i[3:1]};
  end

  for (genvar bank = 0; bank < LoadWordsPerBeat; bank++) begin : gen_slot_bank
    spt_ram_1r1w #(
        .Depth(SlotDepth),
        .Width(SlotDataW)
    ) u_slot_ram (
        .clk    (clk),
        .wen_i  (slot_wen[bank]),
        .waddr_i(slot_waddr),
        .wdata_i(fe_sto_slot_wr_data_i),
        .ren_i  (slot_ren[bank]),
        .raddr_i(slot_raddr),
        .rdata_o(slot_rdata[bank*SlotDataW+:SlotDataW])
    );
  end

  // vector entries
  // The port is registered whole, and the ram and the head fields are written from the copy. A
  // write decoded straight from the port's tenant drove the address pins of every vector macro and
  // the 256 head entries through one gate, which missed timing.
  assign vec_wen = fe_sto_vec_valid_i && !cfg_i.tenant_flush[fe_sto_vec_tenant_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_push_q <= 1'b0;
    end else begin
      vec_push_q <= vec_wen;
    end
  end

  always_ff @(posedge clk) begin
    if (vec_wen) begin
      vec_push_tenant_q <= fe_sto_vec_tenant_i;
      vec_push_index_q <= vq_wptr_q[fe_sto_vec_tenant_i];
      vec_push_data_q <= {fe_sto_vec_entry_i.elem, fe_sto_vec_entry_i.vec};
      vec_push_apri_q <= fe_sto_vec_apri_i;
      vec_push_side_q <= '{
          kind: fe_sto_vec_entry_i.kind,
          slot: fe_sto_vec_entry_i.slot,
          last_use: fe_sto_vec_entry_i.slot_last_use
      };
    end
  end

  assign vec_waddr = {vec_push_tenant_q, vec_push_index_q};

  spt_ram_1r1w #(
      .Depth(VecDepth),
      .Width(VecDataW)
  ) u_vec_ram (
      .clk    (clk),
      .wen_i  (vec_push_q),
      .waddr_i(vec_waddr),
      .wdata_i(vec_push_data_q),
      .ren_i  (vec_ren),
      .raddr_i(vec_raddr),
      .rdata_o(vec_rdata)
  );

  // a-priori blocks at the place of their vector entry, read with the vector when the element is
  // flagged
  spt_ram_1r1w #(
      .Depth(VecDepth),
      .Width(ApriW)
  ) u_apri_ram (
      .clk    (clk),
      .wen_i  (vec_push_q),
      .waddr_i(vec_waddr),
      .wdata_i(vec_push_apri_q),
      .ren_i  (apri_ren),
      .raddr_i(vec_raddr),
      .rdata_o(apri_rdata)
  );

  always_ff @(posedge clk) begin
    if (vec_push_q) begin
      side_q[vec_push_tenant_q][vec_push_index_q] <= vec_push_side_q;
    end
  end

  // queue heads. a release waits until no load of its tenant is in flight, because the
  // element loaded last may still be reading the slot it frees.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic nonempty;
      head_side[t] = side_q[t][vq_rptr_q[t]];
      nonempty = vq_count_q[t] != '0 && !cfg_i.tenant_flush[t];
      head_valid[t] = nonempty && head_side[t].kind == VecKindVector;
      release_take[t] = nonempty && head_side[t].kind == VecKindRelease && !load_busy[t];
      sto_sch_head_meta_o[t] = slot_meta_q[t][head_side[t].slot];
    end
  end

  assign sto_sch_head_valid_o = head_valid;
  assign sto_sch_issue_ready_o = cmd_ready;
  assign issue_take = sch_sto_issue_valid_i && cmd_ready && head_valid[sch_sto_issue_tenant_i];

  // an issued entry keeps its place until the load reads it, and only then goes back to the writer
  always_comb begin
    vq_pop = release_take;
    vq_pop[sch_sto_issue_tenant_i] = vq_pop[sch_sto_issue_tenant_i] || issue_take;
    vec_read_tenant = spt_tenant_t'(vec_raddr[VecAddrW-1-:TenantW]);
    vec_credit = release_take;
    vec_credit[vec_read_tenant] = vec_credit[vec_read_tenant] || vec_ren;
    slot_free = release_take;
    if (load_free_valid) begin
      slot_free[load_free_tenant] = 1'b1;
    end
    slot_commit = '0;
    slot_commit[fe_sto_slot_commit_tenant_i] = fe_sto_slot_commit_i;
  end

  spt_rstore_load #(
      .SlotAddrW(SlotAddrW),
      .SlotPairW(SlotPairW),
      .VecAddrW (VecAddrW),
      .VecDataW (VecDataW)
  ) u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush_i           (cfg_i.tenant_flush),
      .cmd_valid_i       (issue_take),
      .cmd_tenant_i      (sch_sto_issue_tenant_i),
      .cmd_engine_i      (sch_sto_issue_engine_i),
      .cmd_ctx_i         (sch_sto_issue_ctx_i),
      .cmd_rob_i         (sch_sto_issue_rob_i),
      .cmd_entry_i       (vq_rptr_q[sch_sto_issue_tenant_i]),
      .cmd_slot_i        (head_side[sch_sto_issue_tenant_i].slot),
      .cmd_last_use_i    (head_side[sch_sto_issue_tenant_i].last_use),
      .cmd_layers_i      (sto_sch_head_meta_o[sch_sto_issue_tenant_i].layers),
      .cmd_apri_i        (sto_sch_head_meta_o[sch_sto_issue_tenant_i].apri),
      .cmd_ready_o       (cmd_ready),
      .slot_rd_en_o      (slot_ren),
      .slot_rd_addr_o    (slot_raddr),
      .slot_rd_data_i    (slot_rdata),
      .vec_rd_en_o       (vec_ren),
      .vec_rd_addr_o     (vec_raddr),
      .vec_rd_data_i     (vec_rdata),
      .apri_rd_en_o      (apri_ren),
      .apri_rd_data_i    (apri_rdata),
      .load_valid_o      (sto_eng_load_valid_o),
      .load_o            (sto_eng_load_o),
      .slot_free_valid_o (load_free_valid),
      .slot_free_tenant_o(load_free_tenant),
      .busy_o            (load_busy)
  );

  // queue pointers, slot ring and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vq_wptr_q    <= '0;
      vq_rptr_q    <= '0;
      vq_count_q   <= '0;
      vec_credit_q <= '0;
      slot_wptr_q  <= '0;
      slot_rptr_q  <= '0;
      slot_count_q <= '0;
      flush_done_q <= '0;
    end else begin
      vec_credit_q <= vec_credit;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic write;
        logic push;
        write = vec_wen && fe_sto_vec_tenant_i == spt_tenant_t'(t);
        push  = vec_push_q && vec_push_tenant_q == spt_tenant_t'(t);
        if (cfg_i.tenant_flush[t]) begin
          vq_wptr_q[t]    <= '0;
          vq_rptr_q[t]    <= '0;
          vq_count_q[t]   <= '0;
          slot_wptr_q[t]  <= '0;
          slot_rptr_q[t]  <= '0;
          slot_count_q[t] <= '0;
        end else begin
          if (write) begin
            vq_wptr_q[t] <= vq_wptr_q[t] + 1'b1;
          end
          if (vq_pop[t]) begin
            vq_rptr_q[t] <= vq_rptr_q[t] + 1'b1;
          end
          vq_count_q[t] <= vq_count_q[t] + (VecFifoW + 1)'(push) - (VecFifoW + 1)'(vq_pop[t]);
          if (slot_commit[t]) begin
            slot_wptr_q[t] <= slot_wptr_q[t] + 1'b1;
          end
          if (slot_free[t]) begin
            slot_rptr_q[t] <= slot_rptr_q[t] + 1'b1;
          end
          slot_count_q[t] <= slot_count_q[t] + SlotCountW'(slot_commit[t]) -
              SlotCountW'(slot_free[t]);
        end
        flush_done_q[t] <= cfg_i.tenant_flush[t] && !load_busy[t];
      end
    end
  end

  // slot metadata, written a cycle after the commit for the same reason as the queue heads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_wr_q <= 1'b0;
    end else begin
      meta_wr_q <= fe_sto_slot_commit_i;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_sto_slot_commit_i) begin
      meta_wr_tenant_q <= fe_sto_slot_commit_tenant_i;
      meta_wr_slot_q   <= slot_wptr_q[fe_sto_slot_commit_tenant_i];
      meta_wr_data_q   <= fe_sto_slot_commit_meta_i;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_wr_q) begin
      slot_meta_q[meta_wr_tenant_q][meta_wr_slot_q] <= meta_wr_data_q;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      sto_slot_avail_o[t] = slot_count_q[t] != SlotCountW'(RSlots) && !cfg_i.tenant_flush[t];
    end
  end

  assign sto_slot_next_o = slot_wptr_q;
  assign sto_vec_pop_o = vec_credit_q;
  assign sto_csr_flush_done_o = flush_done_q;

endmodule

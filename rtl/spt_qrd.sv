module spt_qrd
  import spt_pkg::*;
  import spt_qrd_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // the unit reads the enables, flushes, weights and the quantum
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_cfg_t                                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [NumTenants-1:0]             ing_qrd_matrix_valid_i,
    input  spt_matrix_id_t [NumTenants-1:0]             ing_qrd_matrix_id_i,
    output logic                                        qrd_ing_chan_rd_en_o,
    output spt_tenant_t                                 qrd_ing_chan_rd_tenant_o,
    output logic           [           5:0]             qrd_ing_chan_rd_addr_o,
    input  logic           [ ChanDataW-1:0]             ing_qrd_chan_rd_data_i,
    output logic           [NumTenants-1:0]             qrd_ing_matrix_pop_o,
    output logic                                        qrd_desc_rd_req_o,
    output spt_tenant_t                                 qrd_desc_rd_tenant_o,
    output spt_tag_t                                    qrd_desc_rd_tag_o,
    input  logic                                        desc_qrd_rd_gnt_i,
    input  logic                                        desc_qrd_rd_valid_i,
    input  spt_job_t                                    desc_qrd_rd_job_i,
    output logic                                        qrd_rot_q_wr_en_o,
    output spt_tenant_t                                 qrd_rot_q_wr_tenant_o,
    output logic           [     QBufW-1:0]             qrd_rot_q_wr_buf_o,
    output logic           [    LayerW-1:0]             qrd_rot_q_wr_col_o,
    output spt_cplx16_t    [  NumPorts-1:0]             qrd_rot_q_wr_data_o,
    output logic                                        qrd_rot_q_commit_o,
    output spt_tenant_t                                 qrd_rot_q_commit_tenant_o,
    output spt_qbuf_meta_t                              qrd_rot_q_commit_meta_o,
    input  logic           [NumTenants-1:0]             rot_qrd_qbuf_free_i,
    output logic                                        qrd_sto_slot_wr_en_o,
    output spt_tenant_t                                 qrd_sto_slot_wr_tenant_o,
    output logic           [    RSlotW-1:0]             qrd_sto_slot_wr_slot_o,
    output logic           [           3:0]             qrd_sto_slot_wr_beat_o,
    output logic           [ SlotDataW-1:0]             qrd_sto_slot_wr_data_o,
    output logic                                        qrd_sto_slot_commit_o,
    output spt_tenant_t                                 qrd_sto_slot_commit_tenant_o,
    output spt_slot_meta_t                              qrd_sto_slot_commit_meta_o,
    input  logic           [NumTenants-1:0]             sto_slot_avail_i,
    input  logic           [NumTenants-1:0][RSlotW-1:0] sto_slot_next_i,
    output logic           [NumTenants-1:0]             qrd_csr_flush_done_o
);

  localparam int unsigned Buffers = 2;

  // arbitration
  logic                                        grant;
  spt_tenant_t                                 grant_tenant;
  logic           [ NumTenants-1:0]            load_busy_mask;
  logic           [ NumTenants-1:0]            holdoff;
  logic           [ NumTenants-1:0]            holdoff_set;
  logic                                        seq_done;
  logic                                        out_done;
  logic                                        drop;
  logic                                        charge;
  logic           [CycleCountW-1:0]            comp_cycles_q;

  // load stage
  logic                                        load_busy;
  spt_tenant_t                                 load_tenant;
  logic                                        loaded;
  logic                                        load_release;
  spt_matrix_id_t                              loaded_id;
  // the threshold, sigma and fault of the job are not needed past the load
  /* verilator lint_off UNUSEDSIGNAL */
  spt_job_t                                    loaded_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  MaxLayers-1:0][NormW-1:0] loaded_norm;
  logic           [    ColumnW-1:0]            loaded_pivot;
  logic                                        load_wr_en;
  logic           [BufferAddrW-1:0]            load_wr_addr;
  spt_qrd_chunk_t                              load_wr_data;

  // compute stage
  logic                                        comp_active_q;
  logic                                        comp_discard_q;
  spt_tenant_t                                 comp_tenant_q;
  logic           [GroupCountW-1:0]            comp_group_q;
  spt_slot_hdr_t                               comp_hdr_q;
  logic           [      NvarW-1:0]            comp_nvar_q;
  logic           [     RSlotW-1:0]            comp_slot_q;
  logic                                        comp_buf_q;
  logic                                        load_buf_q;
  logic                                        seq_done_seen_q;
  logic                                        out_done_seen_q;
  logic           [ NumTenants-1:0][QBufW-1:0] qbuf_wptr_q;
  logic                                        comp_start;
  logic                                        comp_commit;
  logic                                        comp_quiet;

  assign load_busy_mask = load_busy ? (NumTenants'(1) << load_tenant) : '0;

  spt_qrd_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .tenant_en_i     (cfg_i.tenant_en),
      .tenant_flush_i  (cfg_i.tenant_flush),
      .weight_i        (cfg_i.weight),
      .quantum_i       (cfg_i.quantum),
      .matrix_valid_i  (ing_qrd_matrix_valid_i),
      .slot_avail_i    (sto_slot_avail_i),
      .busy_i          (load_busy_mask),
      .load_idle_i     (!load_busy),
      .qbuf_free_i     (rot_qrd_qbuf_free_i),
      .release_i       (drop),
      .release_tenant_i(load_tenant),
      .holdoff_set_i   (holdoff_set),
      .holdoff_o       (holdoff),
      .charge_i        (charge),
      .charge_tenant_i (comp_tenant_q),
      .charge_cycles_i (comp_cycles_q),
      .grant_o         (grant),
      .grant_tenant_o  (grant_tenant)
  );

  spt_qrd_load u_load (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush_i                 (cfg_i.tenant_flush),
      .grant_i                 (grant),
      .grant_tenant_i          (grant_tenant),
      .grant_id_i              (ing_qrd_matrix_id_i[grant_tenant]),
      .qrd_desc_rd_req_o       (qrd_desc_rd_req_o),
      .qrd_desc_rd_tenant_o    (qrd_desc_rd_tenant_o),
      .qrd_desc_rd_tag_o       (qrd_desc_rd_tag_o),
      .desc_qrd_rd_gnt_i       (desc_qrd_rd_gnt_i),
      .desc_qrd_rd_valid_i     (desc_qrd_rd_valid_i),
      .desc_qrd_rd_job_i       (desc_qrd_rd_job_i),
      .qrd_ing_chan_rd_en_o    (qrd_ing_chan_rd_en_o),
      .qrd_ing_chan_rd_tenant_o(qrd_ing_chan_rd_tenant_o),
      .qrd_ing_chan_rd_addr_o  (qrd_ing_chan_rd_addr_o),
      .ing_qrd_chan_rd_data_i  (ing_qrd_chan_rd_data_i),
      .wr_en_o                 (load_wr_en),
      .wr_addr_o               (load_wr_addr),
      .wr_data_o               (load_wr_data),
      .busy_o                  (load_busy),
      .tenant_o                (load_tenant),
      .loaded_o                (loaded),
      .release_i               (load_release),
      .loaded_id_o             (loaded_id),
      .loaded_job_o            (loaded_job),
      .loaded_norm_o           (loaded_norm),
      .loaded_pivot_o          (loaded_pivot)
  );

  // group start: the loaded matrix moves to the compute stage when its tenant has a slot,
  // and is dropped otherwise, so that a tenant without a free slot never holds the unit
  logic load_ready;

  assign load_ready = loaded && !comp_active_q && !cfg_i.tenant_flush[load_tenant] &&
      !holdoff[load_tenant];
  assign comp_start = load_ready && sto_slot_avail_i[load_tenant];
  assign drop = load_ready && !sto_slot_avail_i[load_tenant];
  assign load_release = comp_start || drop;

  // group end: Q columns and slot record written
  assign comp_commit = comp_active_q && seq_done_seen_q && out_done_seen_q;
  assign comp_quiet = comp_discard_q || cfg_i.tenant_flush[comp_tenant_q];
  assign charge = comp_commit && !comp_quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_active_q   <= 1'b0;
      comp_discard_q  <= 1'b0;
      comp_tenant_q   <= '0;
      comp_buf_q      <= 1'b0;
      load_buf_q      <= 1'b0;
      seq_done_seen_q <= 1'b0;
      out_done_seen_q <= 1'b0;
      comp_cycles_q   <= '0;
      qbuf_wptr_q     <= '0;
    end else begin
      if (comp_start) begin
        comp_active_q   <= 1'b1;
        comp_discard_q  <= 1'b0;
        comp_tenant_q   <= load_tenant;
        comp_buf_q      <= load_buf_q;
        load_buf_q      <= !load_buf_q;
        seq_done_seen_q <= 1'b0;
        out_done_seen_q <= 1'b0;
        comp_cycles_q   <= CycleCountW'(1);
      end else if (comp_active_q) begin
        if (comp_cycles_q != '1) begin
          comp_cycles_q <= comp_cycles_q + CycleCountW'(1);
        end
        if (cfg_i.tenant_flush[comp_tenant_q]) begin
          comp_discard_q <= 1'b1;
        end
        if (seq_done) begin
          seq_done_seen_q <= 1'b1;
        end
        if (out_done) begin
          out_done_seen_q <= 1'b1;
        end
        if (comp_commit) begin
          comp_active_q <= 1'b0;
        end
      end

      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (cfg_i.tenant_flush[tenant]) begin
          qbuf_wptr_q[tenant] <= '0;
        end else if (charge && comp_tenant_q == TenantW'(tenant)) begin
          qbuf_wptr_q[tenant] <= next_qbuf(qbuf_wptr_q[tenant]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (comp_start) begin
      comp_group_q           <= loaded_id.group;
      comp_nvar_q            <= loaded_job.desc.nvar;
      comp_hdr_q.tag         <= loaded_id.tag;
      comp_hdr_q.layers      <= loaded_job.desc.layers;
      comp_hdr_q.qam         <= loaded_job.desc.qam;
      comp_hdr_q.perm        <= '0;
      comp_hdr_q.list        <= loaded_job.desc.list;
      comp_hdr_q.sparse      <= loaded_job.desc.sparse;
      comp_hdr_q.budget      <= loaded_job.budget_eff;
      comp_hdr_q.clip        <= loaded_job.clip;
      comp_hdr_q.clip_radius <= loaded_job.clip_radius;
      comp_hdr_q.thr_radius  <= loaded_job.thr_radius;
      comp_hdr_q.inv_mant    <= loaded_job.inv_mant;
      comp_hdr_q.inv_shift   <= loaded_job.inv_shift;
      comp_hdr_q.apri        <= loaded_job.desc.apri;
      comp_hdr_q.nvar        <= loaded_job.desc.nvar;
      comp_slot_q            <= sto_slot_next_i[load_tenant];
    end
  end

  always_comb begin
    holdoff_set = '0;
    if (comp_start) begin
      holdoff_set[load_tenant] = 1'b1;
    end
    if (charge) begin
      holdoff_set[comp_tenant_q] = 1'b1;
    end
  end

  assign qrd_ing_matrix_pop_o = comp_start ? (NumTenants'(1) << load_tenant) : '0;

  // working matrices, one being loaded while the other is factored
  logic                             seq_rd_en;
  logic           [BufferAddrW-1:0] seq_rd_addr;
  logic                             lane_wr_en;
  logic           [    ColumnW-1:0] lane_wr_col;
  logic           [     ChunkW-1:0] lane_wr_chunk;
  spt_qrd_chunk_t                   lane_wr_data;
  spt_qrd_chunk_t                   ram_rdata     [Buffers];
  logic                             rd_buf_q;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : gen_buffer
    logic                             load_owns;
    logic                             wen;
    logic           [BufferAddrW-1:0] waddr;
    spt_qrd_chunk_t                   wdata;

    assign load_owns = load_wr_en && load_buf_q == 1'(buffer);
    assign wen = load_owns || (lane_wr_en && comp_buf_q == 1'(buffer));
    assign waddr = load_owns ? load_wr_addr : buffer_addr(lane_wr_col, lane_wr_chunk);
    assign wdata = load_owns ? load_wr_data : lane_wr_data;

    spt_ram_1r1w #(
        .Depth(BufferDepth),
        .Width(ChunkDataW)
    ) u_ram (
        .clk    (clk),
        .wen_i  (wen),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .ren_i  (seq_rd_en && comp_buf_q == 1'(buffer)),
        .raddr_i(seq_rd_addr),
        .rdata_o(ram_rdata[buffer])
    );
  end

  always_ff @(posedge clk) begin
    if (seq_rd_en) begin
      rd_buf_q <= comp_buf_q;
    end
  end

  // factorization
  logic                                        op_valid;
  spt_qrd_op_t                                 op;
  spt_cplx24_t                                 op_r;
  logic            [   ChunkW-1:0]             q_rd_chunk;
  spt_qrd_qchunk_t                             q_rd_data;
  logic                                        dot_valid;
  logic            [  ColumnW-1:0]             dot_col;
  spt_cplx24_t                                 dot_r;
  logic                                        piv_valid;
  logic                                        piv_norm;
  logic            [   ChunkW-1:0]             piv_chunk;
  logic                                        piv_last;
  spt_qrd_chunk_t                              piv_data;
  logic                                        norm_valid;
  logic            [    NormW-1:0]             norm;
  logic                                        qcol_valid;
  logic            [   LayerW-1:0]             qcol_index;
  spt_cplx16_t     [ NumPorts-1:0]             qcol_data;
  logic                                        qpass_valid;
  logic            [   ChunkW-1:0]             qpass_chunk;
  logic            [     InvW-1:0]             qpass_inv;
  logic            [   ShiftW-1:0]             qpass_shift;
  logic                                        sqrt_start;
  logic            [    NormW-1:0]             sqrt_norm;
  logic                                        sqrt_root_valid;
  logic            [    RootW-1:0]             sqrt_root;
  logic                                        sqrt_done;
  logic            [     InvW-1:0]             sqrt_inv;
  logic            [   ShiftW-1:0]             sqrt_shift;
  logic                                        lvl_in_valid;
  logic                                        lvl_in_diag;
  spt_cplx24_t                                 lvl_in_r;
  spt_qam_e                                    lvl_in_qam;
  spt_qrd_user_t                               lvl_in_user;
  logic            [MaxLayers-1:0][LayerW-1:0] perm;
  logic                                        perm_valid;

  spt_qrd_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_i          (comp_start),
      .start_layers_i   (loaded_job.desc.layers),
      .start_qam_i      (loaded_job.desc.qam),
      .start_norm_i     (loaded_norm),
      .start_pivot_i    (loaded_pivot),
      .done_o           (seq_done),
      .rd_en_o          (seq_rd_en),
      .rd_addr_o        (seq_rd_addr),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_r_o           (op_r),
      .q_rd_chunk_o     (q_rd_chunk),
      .dot_valid_i      (dot_valid),
      .dot_col_i        (dot_col),
      .dot_r_i          (dot_r),
      .norm_valid_i     (norm_valid),
      .norm_i           (norm),
      .qcol_valid_i     (qcol_valid),
      .qcol_index_o     (qcol_index),
      .qpass_valid_o    (qpass_valid),
      .qpass_chunk_o    (qpass_chunk),
      .qpass_inv_o      (qpass_inv),
      .qpass_shift_o    (qpass_shift),
      .sqrt_start_o     (sqrt_start),
      .sqrt_norm_o      (sqrt_norm),
      .sqrt_root_valid_i(sqrt_root_valid),
      .sqrt_root_i      (sqrt_root),
      .sqrt_done_i      (sqrt_done),
      .sqrt_inv_i       (sqrt_inv),
      .sqrt_shift_i     (sqrt_shift),
      .lvl_valid_o      (lvl_in_valid),
      .lvl_diag_o       (lvl_in_diag),
      .lvl_r_o          (lvl_in_r),
      .lvl_qam_o        (lvl_in_qam),
      .lvl_user_o       (lvl_in_user),
      .perm_o           (perm),
      .perm_valid_o     (perm_valid)
  );

  spt_qrd_lanes u_lanes (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_valid_i (op_valid),
      .op_i       (op),
      .op_r_i     (op_r),
      .ram_rdata_i(ram_rdata[rd_buf_q]),
      .q_chunk_i  (q_rd_data),
      .wr_en_o    (lane_wr_en),
      .wr_col_o   (lane_wr_col),
      .wr_chunk_o (lane_wr_chunk),
      .wr_data_o  (lane_wr_data),
      .piv_valid_o(piv_valid),
      .piv_norm_o (piv_norm),
      .piv_chunk_o(piv_chunk),
      .piv_last_o (piv_last),
      .piv_data_o (piv_data),
      .dot_valid_o(dot_valid),
      .dot_col_o  (dot_col),
      .dot_r_o    (dot_r)
  );

  spt_qrd_pivot u_pivot (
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

  spt_qrd_sqrt u_sqrt (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (sqrt_start),
      .norm_i      (sqrt_norm),
      .root_valid_o(sqrt_root_valid),
      .root_o      (sqrt_root),
      .done_o      (sqrt_done),
      .inv_o       (sqrt_inv),
      .shift_o     (sqrt_shift)
  );

  // level constants and the slot record
  logic                             lvl_out_valid;
  logic             [          7:0] lvl_out_user;
  spt_cplx24_t                      lvl_out_rs;
  spt_layer_const_t                 lvl_out_const;
  spt_slot_hdr_t                    slot_hdr;
  logic                             out_wr_en;
  logic             [          3:0] out_wr_beat;
  logic             [SlotDataW-1:0] out_wr_data;

  spt_lvlconst u_lvlconst (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (lvl_in_valid),
      .in_diag_i  (lvl_in_diag),
      .in_r_i     (lvl_in_r),
      .in_qam_i   (lvl_in_qam),
      .in_sigma2_i(comp_nvar_q),
      .in_user_i  (lvl_in_user),
      .out_valid_o(lvl_out_valid),
      .out_user_o (lvl_out_user),
      .out_rs_o   (lvl_out_rs),
      .out_const_o(lvl_out_const)
  );

  always_comb begin
    slot_hdr = comp_hdr_q;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < comp_hdr_q.layers) begin
        slot_hdr.perm[layer] = perm[layer];
      end
    end
  end

  spt_qrd_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (comp_start),
      .start_layers_i(loaded_job.desc.layers),
      .lvl_valid_i   (lvl_out_valid),
      .lvl_user_i    (lvl_out_user),
      .lvl_rs_i      (lvl_out_rs),
      .lvl_const_i   (lvl_out_const),
      .perm_i        (perm),
      .perm_valid_i  (perm_valid),
      .hdr_i         (slot_hdr),
      .wr_en_o       (out_wr_en),
      .wr_beat_o     (out_wr_beat),
      .wr_data_o     (out_wr_data),
      .done_o        (out_done)
  );

  // downstream writes and commits
  logic [BitCountW-1:0] coded_bits;

  always_comb begin
    coded_bits = '0;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < comp_hdr_q.layers) begin
        coded_bits += BitCountW'(qam_bits(spt_qam_e'(comp_hdr_q.qam[layer])));
      end
    end
  end

  assign qrd_rot_q_wr_en_o                 = qcol_valid && !comp_quiet;
  assign qrd_rot_q_wr_tenant_o             = comp_tenant_q;
  assign qrd_rot_q_wr_buf_o                = qbuf_wptr_q[comp_tenant_q];
  assign qrd_rot_q_wr_col_o                = qcol_index;
  assign qrd_rot_q_wr_data_o               = qcol_data;

  assign qrd_rot_q_commit_o                = charge;
  assign qrd_rot_q_commit_tenant_o         = comp_tenant_q;
  assign qrd_rot_q_commit_meta_o.tag       = comp_hdr_q.tag;
  assign qrd_rot_q_commit_meta_o.group     = comp_group_q;
  assign qrd_rot_q_commit_meta_o.layers    = comp_hdr_q.layers;
  assign qrd_rot_q_commit_meta_o.slot      = comp_slot_q;

  assign qrd_sto_slot_wr_en_o              = out_wr_en && !comp_quiet;
  assign qrd_sto_slot_wr_tenant_o          = comp_tenant_q;
  assign qrd_sto_slot_wr_slot_o            = comp_slot_q;
  assign qrd_sto_slot_wr_beat_o            = out_wr_beat;
  assign qrd_sto_slot_wr_data_o            = out_wr_data;

  assign qrd_sto_slot_commit_o             = charge;
  assign qrd_sto_slot_commit_tenant_o      = comp_tenant_q;
  assign qrd_sto_slot_commit_meta_o.tag    = comp_hdr_q.tag;
  assign qrd_sto_slot_commit_meta_o.layers = comp_hdr_q.layers;
  assign qrd_sto_slot_commit_meta_o.budget = comp_hdr_q.budget;
  assign qrd_sto_slot_commit_meta_o.bits   = coded_bits;
  assign qrd_sto_slot_commit_meta_o.apri   = comp_hdr_q.apri;

  // flush done once neither stage holds undiscarded work of the tenant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qrd_csr_flush_done_o <= '0;
    end else begin
      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        qrd_csr_flush_done_o[tenant] <= cfg_i.tenant_flush[tenant] &&
            !(load_busy && load_tenant == TenantW'(tenant)) &&
            !(grant && grant_tenant == TenantW'(tenant)) &&
            !(comp_active_q && comp_tenant_q == TenantW'(tenant) && !comp_discard_q);
      end
    end
  end

endmodule

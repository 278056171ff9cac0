module spt_ingress_rec
  import spt_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       row_wr_en_i,
    input  spt_tenant_t                                                row_wr_tenant_i,
    input  logic           [    LayerW-1:0]                            row_wr_row_i,
    input  logic           [   FeDataW-1:0]                            row_wr_data_i,
    input  logic           [NumTenants-1:0]                            record_req_i,
    input  logic           [NumTenants-1:0]                            record_cancel_i,
    input  logic           [NumTenants-1:0][MaxLayers-1:0][LayerW-1:0] record_perm_i,
    input  logic           [NumTenants-1:0][    NvarW-1:0]             record_weight_i,
    input  spt_tag_t       [NumTenants-1:0]                            cur_tag_i,
    input  spt_job_t       [NumTenants-1:0]                            cur_job_i,
    output logic           [NumTenants-1:0]                            record_done_o,
    output logic           [    RSlotW-1:0]                            record_slot_o,
    input  logic           [NumTenants-1:0][   RSlotW-1:0]             sto_slot_next_i,
    output logic                                                       ing_sto_slot_wr_en_o,
    output spt_tenant_t                                                ing_sto_slot_wr_tenant_o,
    output logic           [    RSlotW-1:0]                            ing_sto_slot_wr_slot_o,
    output logic           [           3:0]                            ing_sto_slot_wr_beat_o,
    output logic           [ SlotDataW-1:0]                            ing_sto_slot_wr_data_o,
    output logic                                                       ing_sto_slot_commit_o,
    output spt_tenant_t                                                ing_sto_slot_commit_tenant_o,
    output spt_slot_meta_t                                             ing_sto_slot_commit_meta_o,
    output logic           [NumTenants-1:0]                            idle_o
);

  localparam int unsigned ConstW = $bits(spt_layer_const_t);
  localparam int unsigned RsW = $bits(spt_cplx24_t);
  localparam int unsigned RsPerBeat = 5;

  // The commit comes in the cycle before record-done, so that a cancel in any earlier cycle stops
  // it. The front end counts a close from record-done on as a release of a committed slot.
  typedef enum logic [2:0] {
    RecIdle   = 3'd0,
    RecIssue  = 3'd1,
    RecDrain  = 3'd2,
    RecWait   = 3'd3,
    RecCommit = 3'd4,
    RecDone   = 3'd5
  } rec_state_e;

  // upper-triangle entries of n layers
  function automatic logic [5:0] triangle(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd2:    triangle = 6'd1;
      4'd3:    triangle = 6'd3;
      4'd4:    triangle = 6'd6;
      4'd5:    triangle = 6'd10;
      4'd6:    triangle = 6'd15;
      4'd7:    triangle = 6'd21;
      4'd8:    triangle = 6'd28;
      default: triangle = 6'd0;
    endcase
  endfunction

  rec_state_e                                state_q;
  spt_tenant_t                               tenant_q;
  spt_tenant_t                               last_q;
  spt_tag_t                                  tag_q;
  // verilator lint_off UNUSEDSIGNAL
  // the record takes the header fields of the job, not its counts
  spt_job_t                                  job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  MaxLayers-1:0][LayerW-1:0] perm_q;
  logic        [      NvarW-1:0]             weight_q;
  logic        [     RSlotW-1:0]             slot_q;
  logic                                      cancel_q;
  logic        [     LayerW-1:0]             row_q;
  logic        [     LayerW-1:0]             col_q;
  logic        [LayerCountW-1:0]             layers;
  logic        [     LayerW-1:0]             last_layer;

  assign layers = job_q.desc.layers;
  assign last_layer = LayerW'(layers - 1'b1);

  // request selection
  logic        pick_found;
  spt_tenant_t pick;

  always_comb begin
    pick_found = 1'b0;
    pick = '0;
    for (int unsigned k = 1; k <= NumTenants; k++) begin
      spt_tenant_t t;
      t = last_q + TenantW'(k);
      if (!pick_found && record_req_i[t]) begin
        pick_found = 1'b1;
        pick = t;
      end
    end
  end

  // row store
  logic               row_ren;
  logic [ LayerW-1:0] row_raddr;
  logic [FeDataW-1:0] row_rdata;
  logic               start;
  logic               issue;
  logic               issue_last;
  logic               out_last;
  logic               out_diag;

  assign start = state_q == RecIdle && pick_found;
  assign issue = state_q == RecIssue;
  assign issue_last = issue && row_q == last_layer && col_q == last_layer;
  assign row_ren = start || (issue && col_q == last_layer && row_q != last_layer);
  assign row_raddr = start ? '0 : row_q + 1'b1;

  spt_ram_1r1w #(
      .Depth(NumTenants * MaxLayers),
      .Width(FeDataW)
  ) u_row_ram (
      .clk    (clk),
      .wen_i  (row_wr_en_i),
      .waddr_i({row_wr_tenant_i, row_wr_row_i}),
      .wdata_i(row_wr_data_i),
      .ren_i  (row_ren),
      .raddr_i({start ? pick : tenant_q, row_raddr}),
      .rdata_o(row_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= RecIdle;
      tenant_q <= '0;
      last_q   <= '0;
      row_q    <= '0;
      col_q    <= '0;
      cancel_q <= 1'b0;
    end else begin
      if (state_q != RecIdle && record_cancel_i[tenant_q]) begin
        cancel_q <= 1'b1;
      end
      unique case (state_q)
        RecIdle: begin
          if (pick_found) begin
            state_q  <= RecIssue;
            tenant_q <= pick;
            last_q   <= pick;
            row_q    <= '0;
            col_q    <= '0;
            cancel_q <= 1'b0;
          end
        end
        RecIssue: begin
          if (col_q == last_layer) begin
            if (row_q == last_layer) begin
              state_q <= RecDrain;
            end else begin
              row_q <= row_q + 1'b1;
              col_q <= row_q + 1'b1;
            end
          end else begin
            col_q <= col_q + 1'b1;
          end
        end
        RecDrain: begin
          if (out_last) begin
            state_q <= RecWait;
          end
        end
        RecWait: begin
          state_q <= RecCommit;
        end
        RecCommit: begin
          state_q <= RecDone;
        end
        default: begin
          state_q <= RecIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag_q    <= cur_tag_i[pick];
      job_q    <= cur_job_i[pick];
      perm_q   <= record_perm_i[pick];
      weight_q <= record_weight_i[pick];
      slot_q   <= sto_slot_next_i[pick];
    end
  end

  // level constants, one entry a cycle
  logic             [SampleW-1:0] entry_re;
  logic             [SampleW-1:0] entry_im;
  spt_cplx24_t                    entry;
  logic                           diag;
  logic                           out_valid;
  // verilator lint_off UNUSEDSIGNAL
  // only the last and diagonal marks are sent through the user bits
  logic             [        7:0] out_user;
  // verilator lint_on UNUSEDSIGNAL
  spt_cplx24_t                    out_rs;
  spt_layer_const_t               out_const;

  assign diag = row_q == col_q;
  assign entry_re = row_rdata[32*col_q+:SampleW];
  assign entry_im = row_rdata[32*col_q+16+:SampleW];
  assign entry.re = RW'($signed(entry_re)) <<< 4;
  assign entry.im = diag ? '0 : RW'($signed(entry_im)) <<< 4;

  spt_lvlconst u_lvlconst (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (issue),
      .in_diag_i  (diag),
      .in_r_i     (entry),
      .in_qam_i   (spt_qam_e'(job_q.desc.qam[perm_q[col_q]])),
      .in_sigma2_i(weight_q),
      .in_user_i  ({issue_last, diag, 6'd0}),
      .out_valid_o(out_valid),
      .out_user_o (out_user),
      .out_rs_o   (out_rs),
      .out_const_o(out_const)
  );

  // record beats from the outputs in issue order
  logic          [   LayerW-1:0] diag_count_q;
  logic          [          5:0] rs_count_q;
  logic          [          2:0] rs_pos_q;
  logic          [          3:0] rs_beat_q;
  logic          [SlotDataW-1:0] const_acc_q;
  logic          [SlotDataW-1:0] rs_acc_q;
  logic          [SlotDataW-1:0] const_beat;
  logic          [SlotDataW-1:0] rs_beat;
  logic                          const_full;
  logic                          rs_full;
  logic          [          3:0] const_beats;
  logic                          wr_en;
  logic          [          3:0] wr_beat;
  logic          [SlotDataW-1:0] wr_data;
  spt_slot_hdr_t                 header;

  assign out_last = out_valid && out_user[7];
  assign out_diag = out_user[6];

  always_comb begin
    const_beat = const_acc_q;
    const_beat[128*diag_count_q[0]+:ConstW] = out_const;
    rs_beat = rs_acc_q;
    rs_beat[RsW*rs_pos_q+:RsW] = out_rs;
    const_full = diag_count_q[0] || diag_count_q == last_layer;
    rs_full = rs_pos_q == 3'(RsPerBeat - 1) || rs_count_q + 1'b1 == triangle(layers);
    const_beats = 4'((layers + 1'b1) >> 1);
  end

  always_comb begin
    header = '{
        tag: tag_q,
        layers: layers,
        qam: job_q.desc.qam,
        perm: perm_q,
        list: job_q.desc.list,
        sparse: job_q.desc.sparse,
        budget: job_q.budget_eff,
        clip: job_q.clip,
        clip_radius: job_q.clip_radius,
        thr_radius: job_q.thr_radius,
        inv_mant: job_q.inv_mant,
        inv_shift: job_q.inv_shift,
        apri: job_q.desc.apri,
        nvar: job_q.desc.nvar
    };
    wr_en = 1'b0;
    wr_beat = '0;
    wr_data = '0;
    if (state_q == RecIssue && row_q == '0 && col_q == '0) begin
      wr_en   = 1'b1;
      wr_data = SlotDataW'(header);
    end else if (out_valid && out_diag && const_full) begin
      wr_en   = 1'b1;
      wr_beat = 4'd1 + 4'(diag_count_q >> 1);
      wr_data = const_beat;
    end else if (out_valid && !out_diag && rs_full) begin
      wr_en   = 1'b1;
      wr_beat = 4'd1 + const_beats + rs_beat_q;
      wr_data = rs_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_count_q <= '0;
      rs_count_q   <= '0;
      rs_pos_q     <= '0;
      rs_beat_q    <= '0;
    end else if (start) begin
      diag_count_q <= '0;
      rs_count_q   <= '0;
      rs_pos_q     <= '0;
      rs_beat_q    <= '0;
    end else if (out_valid) begin
      if (out_diag) begin
        diag_count_q <= diag_count_q + 1'b1;
      end else begin
        rs_count_q <= rs_count_q + 1'b1;
        if (rs_full) begin
          rs_pos_q  <= '0;
          rs_beat_q <= rs_beat_q + 1'b1;
        end else begin
          rs_pos_q <= rs_pos_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      const_acc_q <= '0;
      rs_acc_q    <= '0;
    end else if (out_valid && out_diag) begin
      const_acc_q <= const_full ? '0 : const_beat;
    end else if (out_valid) begin
      rs_acc_q <= rs_full ? '0 : rs_beat;
    end
  end

  // slot port
  logic [BitCountW-1:0] coded_bits;

  always_comb begin
    coded_bits = '0;
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      if (LayerCountW'(l) < layers) begin
        coded_bits += BitCountW'(qam_bits(spt_qam_e'(job_q.desc.qam[l])));
      end
    end
  end

  assign ing_sto_slot_wr_en_o = wr_en && !cancel_q && !record_cancel_i[tenant_q];
  assign ing_sto_slot_wr_tenant_o = tenant_q;
  assign ing_sto_slot_wr_slot_o = slot_q;
  assign ing_sto_slot_wr_beat_o = wr_beat;
  assign ing_sto_slot_wr_data_o = wr_data;
  // The live cancel must stay on the commit. The front end counts a close in this cycle as a
  // cancel, so a registered one would commit a record that the front end never releases.
  assign ing_sto_slot_commit_o = state_q == RecCommit && !cancel_q && !record_cancel_i[tenant_q];
  assign ing_sto_slot_commit_tenant_o = tenant_q;
  assign ing_sto_slot_commit_meta_o = '{
          tag: tag_q,
          layers: layers,
          budget: job_q.budget_eff,
          bits: coded_bits,
          apri: job_q.desc.apri
      };

  always_comb begin
    record_done_o = '0;
    record_done_o[tenant_q] = state_q == RecDone;
  end
  assign record_slot_o = slot_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      idle_o[t] = state_q == RecIdle || tenant_q != spt_tenant_t'(t);
    end
  end

endmodule

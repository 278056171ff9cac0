module spt_desc
  import spt_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // only the enables, flushes and snapshot fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_cfg_t                                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          csr_desc_submit_valid_i,
    input  spt_tenant_t                                   csr_desc_submit_tenant_i,
    input  spt_desc_t                                     csr_desc_submit_desc_i,
    output logic                                          desc_csr_submit_done_o,
    output logic                                          desc_csr_submit_ok_o,
    output logic        [NumTenants-1:0][       TagW-1:0] desc_csr_next_tag_o,
    output logic        [NumTenants-1:0][QueueCountW-1:0] desc_csr_queue_count_o,
    output logic                                          desc_csr_done_valid_o,
    output spt_tenant_t                                   desc_csr_done_tenant_o,
    output spt_tag_t                                      desc_csr_done_tag_o,
    output spt_fault_e                                    desc_csr_done_fault_o,
    output logic                                          desc_csr_fault_valid_o,
    output spt_tenant_t                                   desc_csr_fault_tenant_o,
    output spt_tag_t                                      desc_csr_fault_tag_o,
    output spt_fault_e                                    desc_csr_fault_code_o,
    output logic        [NumTenants-1:0]                  desc_csr_flush_done_o,
    output logic        [NumTenants-1:0][       TagW-1:0] desc_ing_next_tag_o,
    output logic        [NumTenants-1:0][ QueueDepth-1:0] desc_ing_malformed_o,
    output logic        [NumTenants-1:0][ QueueDepth-1:0] desc_ing_apri_o,
    input  logic                                          ing_desc_rd_req_i,
    input  spt_tenant_t                                   ing_desc_rd_tenant_i,
    // a read addresses the queue slot, the low bits of the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_tag_t                                      ing_desc_rd_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          desc_ing_rd_gnt_o,
    output logic                                          desc_ing_rd_valid_o,
    output spt_job_t                                      desc_ing_rd_job_o,
    input  logic                                          qrd_desc_rd_req_i,
    input  spt_tenant_t                                   qrd_desc_rd_tenant_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  spt_tag_t                                      qrd_desc_rd_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          desc_qrd_rd_gnt_o,
    output logic                                          desc_qrd_rd_valid_o,
    output spt_job_t                                      desc_qrd_rd_job_o,
    input  logic                                          ing_desc_close_valid_i,
    input  spt_close_t                                    ing_desc_close_i,
    input  logic                                          egr_desc_sent_valid_i,
    input  spt_tenant_t                                   egr_desc_sent_tenant_i,
    input  spt_tag_t                                      egr_desc_sent_tag_i
);

  localparam int unsigned QueueEntries = NumTenants * QueueDepth;
  localparam int unsigned EntryW = TenantW + QueueSlotW;
  localparam int unsigned JobW = $bits(spt_job_t);
  localparam int unsigned AcceptW = ElemCountW + 1;
  localparam int unsigned QuotientW = 18;
  // a power-of-two variance gives 2^17, which saturates while the job field is 17 bits wide
  localparam logic [QuotientW-1:0] InvMantMax = QuotientW'((64'd1 << InvMantW) - 64'd1);

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [AcceptW-1:0] accept_t;

  // close record of one queue entry
  typedef struct packed {
    accept_t    accepted;
    spt_fault_e fault;
  } close_info_t;

  typedef enum logic [1:0] {
    SubIdle,
    SubCheck,
    SubCompute,
    SubWrite
  } sub_state_e;

  typedef enum logic {
    ClientIng = 1'b0,
    ClientQrd = 1'b1
  } client_e;

  function automatic entry_t entry_of(spt_tenant_t tenant, logic [QueueSlotW-1:0] slot);
    return {tenant, slot};
  endfunction

  logic        [ NumTenants-1:0]                 flush;

  // per-tenant queue state
  spt_tag_t    [ NumTenants-1:0]                 next_tag_q;
  spt_tag_t    [ NumTenants-1:0]                 next_tag_d;
  spt_tag_t    [ NumTenants-1:0]                 head_q;
  spt_tag_t    [ NumTenants-1:0]                 head_d;
  logic        [ NumTenants-1:0][QueueDepth-1:0] closed_q;
  logic        [ NumTenants-1:0][QueueDepth-1:0] closed_d;
  logic        [ NumTenants-1:0][QueueDepth-1:0] malformed_q;
  logic        [ NumTenants-1:0][QueueDepth-1:0] malformed_d;
  logic        [ NumTenants-1:0][QueueDepth-1:0] apri_q;
  logic        [ NumTenants-1:0][QueueDepth-1:0] apri_d;
  logic        [ NumTenants-1:0]                 head_loaded_q;
  logic        [ NumTenants-1:0]                 head_loaded_d;
  accept_t     [ NumTenants-1:0]                 head_accepted_q;
  spt_fault_e  [ NumTenants-1:0]                 head_fault_q;
  logic        [ NumTenants-1:0]                 sent_valid_q;
  logic        [ NumTenants-1:0]                 sent_valid_d;
  spt_tag_t    [ NumTenants-1:0]                 sent_tag_q;
  spt_tag_t    [ NumTenants-1:0]                 sent_tag_d;
  accept_t     [ NumTenants-1:0]                 sent_count_q;
  accept_t     [ NumTenants-1:0]                 sent_count_d;
  logic        [ NumTenants-1:0]                 flush_done_q;

  logic        [ NumTenants-1:0][      TagW-1:0] queue_count;
  logic        [ NumTenants-1:0]                 head_closed;
  logic        [ NumTenants-1:0]                 head_sent;
  logic        [ NumTenants-1:0]                 load_request;
  logic        [ NumTenants-1:0]                 complete_request;

  // head record loads from the close ram
  logic                                          load_valid_q;
  spt_tenant_t                                   load_tenant_q;
  logic                                          load_any;
  spt_tenant_t                                   load_pick;
  spt_tenant_t                                   load_last_q;
  logic                                          load_take;

  // completion events
  spt_tenant_t                                   done_pick;
  spt_tenant_t                                   done_last_q;
  logic                                          done_any;
  logic                                          done_valid_q;
  spt_tenant_t                                   done_tenant_q;
  spt_tag_t                                      done_tag_q;
  spt_fault_e                                    done_fault_q;

  // fault events
  logic                                          fault_valid_q;
  spt_tenant_t                                   fault_tenant_q;
  spt_tag_t                                      fault_tag_q;
  spt_fault_e                                    fault_code_q;

  // closes and sent elements
  logic                                          close_take;
  logic                                          sent_take;

  // submit
  sub_state_e                                    sub_state_q;
  spt_tenant_t                                   sub_tenant_q;
  logic        [ NumTenants-1:0]                 sub_tenant_onehot_q;
  spt_tag_t                                      sub_tag_q;
  logic        [ QueueDepth-1:0]                 sub_slot_onehot_q;
  spt_desc_t                                     sub_desc_q;
  logic        [      ClipW-1:0]                 sub_clip_q;
  logic        [      ClipW-1:0]                 sub_threshold_q;
  logic        [    BudgetW-1:0]                 sub_cap_q;
  logic                                          sub_refuse_q;
  spt_fault_e                                    sub_fault_q;
  logic        [    BudgetW-1:0]                 sub_budget_eff_q;
  logic        [    MetricW-1:0]                 sub_clip_radius_q;
  logic        [    MetricW-1:0]                 sub_thr_radius_q;
  logic                                          sub_done_q;
  logic                                          sub_ok_q;
  logic                                          sub_accept;
  logic                                          sub_refuse;
  logic                                          sub_write;
  logic        [ NumTenants-1:0]                 sub_write_tenant;
  logic                                          sub_malformed;
  spt_fault_e                                    sub_fault;
  logic        [    BudgetW-1:0]                 sub_budget_eff;
  logic        [ClipW+NvarW-1:0]                 sub_clip_product;
  logic        [ClipW+NvarW-1:0]                 sub_thr_product;
  logic                                          recip_start;
  logic                                          recip_done;
  logic        [     SigmaW-1:0]                 recip_sigma;
  logic        [  QuotientW-1:0]                 recip_inv_mant;
  logic        [  InvShiftW-1:0]                 recip_inv_shift;
  spt_job_t                                      job_wdata;

  // job read port
  logic                                          rd_gnt_ing;
  logic                                          rd_gnt_qrd;
  client_e                                       rd_last_q;
  logic                                          rd_valid_s1_q;
  client_e                                       rd_client_s1_q;
  entry_t                                        rd_entry_s1_q;
  logic                                          rd_valid_s2_q;
  client_e                                       rd_client_s2_q;
  spt_job_t                                      rd_job_s2;

  // close ram ports
  logic                                          close_wen;
  entry_t                                        close_waddr;
  close_info_t                                   close_wdata;
  close_info_t                                   close_rdata;

  assign flush = cfg_i.tenant_flush;

  // queue status
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      queue_count[t] = next_tag_q[t] - head_q[t];
      head_closed[t] = closed_q[t][head_q[t][QueueSlotW-1:0]];
      load_request[t] = queue_count[t] != '0 && head_closed[t] && !head_loaded_q[t] &&
          !(load_valid_q && load_tenant_q == spt_tenant_t'(t)) && !flush[t];
      head_sent[t] = head_accepted_q[t] == '0 || (sent_valid_q[t] &&
          (sent_tag_q[t] != head_q[t] || sent_count_q[t] == head_accepted_q[t]));
      complete_request[t] = head_loaded_q[t] && head_sent[t] && !flush[t];
    end
  end

  spt_rr_pick #(
      .Count   (NumTenants),
      .HoldLast(1'b1)
  ) u_load_pick (
      .request_i(load_request),
      .last_i   (load_last_q),
      .valid_o  (load_any),
      .index_o  (load_pick)
  );

  spt_rr_pick #(
      .Count   (NumTenants),
      .HoldLast(1'b1)
  ) u_done_pick (
      .request_i(complete_request),
      .last_i   (done_last_q),
      .valid_o  (done_any),
      .index_o  (done_pick)
  );

  assign load_take  = load_valid_q && !flush[load_tenant_q];
  assign close_take = ing_desc_close_valid_i && !flush[ing_desc_close_i.tenant];
  assign sent_take  = egr_desc_sent_valid_i && !flush[egr_desc_sent_tenant_i];

  // validation of the staged descriptor
  always_comb begin
    sub_budget_eff = sub_desc_q.budget < sub_cap_q ? sub_desc_q.budget : sub_cap_q;
    if (sub_desc_q.elems == '0) begin
      sub_fault = FaultElems;
    end else if (sub_desc_q.layers == '0 || sub_desc_q.layers > LayerCountW'(MaxLayers)) begin
      sub_fault = FaultLayers;
    end else if (sub_desc_q.group < min_group(sub_desc_q.layers)) begin
      sub_fault = FaultGroup;
    end else if (sub_desc_q.nvar == '0) begin
      sub_fault = FaultNvar;
    end else if (sub_desc_q.list == '0 || sub_desc_q.list > ListCountW'(MaxList)) begin
      sub_fault = FaultList;
    end else if (sub_desc_q.sparse > SparseW'(MaxSparse)) begin
      sub_fault = FaultSparse;
    end else if (sub_budget_eff < BudgetW'({sub_desc_q.layers, 1'b0})) begin
      sub_fault = FaultBudget;
    end else begin
      sub_fault = FaultNone;
    end
    sub_clip_product = (ClipW + NvarW)'(sub_clip_q) * (ClipW + NvarW)'(sub_desc_q.nvar);
    sub_thr_product  = (ClipW + NvarW)'(sub_threshold_q) * (ClipW + NvarW)'(sub_desc_q.nvar);
  end

  // submit sequencing
  assign sub_accept = sub_state_q == SubIdle && csr_desc_submit_valid_i && !sub_done_q;
  assign sub_refuse = !cfg_i.tenant_en[csr_desc_submit_tenant_i] ||
      flush[csr_desc_submit_tenant_i] ||
      queue_count[csr_desc_submit_tenant_i] == TagW'(QueueDepth);
  assign recip_start = sub_state_q == SubCheck && !sub_refuse_q;
  assign sub_write = sub_state_q == SubWrite && !ing_desc_close_valid_i;
  assign sub_malformed = sub_fault_q != FaultNone;
  assign sub_write_tenant = sub_write ? sub_tenant_onehot_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_state_q <= SubIdle;
      sub_done_q  <= 1'b0;
      sub_ok_q    <= 1'b0;
    end else begin
      sub_done_q <= 1'b0;
      unique case (sub_state_q)
        SubIdle: begin
          if (sub_accept) begin
            sub_state_q <= SubCheck;
          end
        end
        SubCheck: begin
          if (sub_refuse_q) begin
            sub_done_q  <= 1'b1;
            sub_ok_q    <= 1'b0;
            sub_state_q <= SubIdle;
          end else begin
            sub_state_q <= SubCompute;
          end
        end
        SubCompute: begin
          if (recip_done) begin
            sub_state_q <= SubWrite;
          end
        end
        default: begin
          if (sub_write) begin
            sub_done_q  <= 1'b1;
            sub_ok_q    <= 1'b1;
            sub_state_q <= SubIdle;
          end
        end
      endcase
    end
  end

  // The tenant and slot selects of the write are decoded a cycle ahead into their own registers,
  // because a select decoded at the write fed the job ram macros and the queue state from one
  // unbuffered gate. Each copy holds a different function, so synthesis does not merge them.
  always_ff @(posedge clk) begin
    if (sub_accept) begin
      sub_tenant_q        <= csr_desc_submit_tenant_i;
      sub_tenant_onehot_q <= NumTenants'(1) << csr_desc_submit_tenant_i;
      sub_desc_q          <= csr_desc_submit_desc_i;
      sub_clip_q          <= cfg_i.clip[csr_desc_submit_tenant_i];
      sub_threshold_q     <= cfg_i.threshold[csr_desc_submit_tenant_i];
      sub_cap_q           <= cfg_i.budget_cap[csr_desc_submit_tenant_i];
      sub_refuse_q        <= sub_refuse;
    end
    if (sub_state_q == SubCheck) begin
      sub_fault_q       <= sub_fault;
      sub_budget_eff_q  <= sub_budget_eff;
      sub_clip_radius_q <= MetricW'(sub_clip_product);
      sub_thr_radius_q  <= MetricW'(sub_thr_product);
      sub_tag_q         <= next_tag_q[sub_tenant_q];
      sub_slot_onehot_q <= QueueDepth'(1) << next_tag_q[sub_tenant_q][QueueSlotW-1:0];
    end
  end

  spt_desc_recip u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_i    (recip_start),
      .nvar_i     (sub_desc_q.nvar),
      .done_o     (recip_done),
      .sigma_o    (recip_sigma),
      .inv_mant_o (recip_inv_mant),
      .inv_shift_o(recip_inv_shift)
  );

  // queue entry
  always_comb begin
    job_wdata             = '0;
    job_wdata.desc        = sub_desc_q;
    job_wdata.clip        = sub_clip_q;
    job_wdata.threshold   = sub_threshold_q;
    job_wdata.budget_eff  = sub_budget_eff_q;
    job_wdata.clip_radius = sub_clip_radius_q;
    job_wdata.thr_radius  = sub_thr_radius_q;
    job_wdata.inv_mant    = InvMantW'(recip_inv_mant > InvMantMax ? InvMantMax : recip_inv_mant);
    job_wdata.inv_shift   = recip_inv_shift;
    job_wdata.sigma       = recip_sigma;
    job_wdata.fault       = sub_fault_q;
  end

  spt_ram_1r1w #(
      .Depth(QueueEntries),
      .Width(JobW)
  ) u_job_ram (
      .clk    (clk),
      .wen_i  (sub_write),
      .waddr_i(entry_of(sub_tenant_q, sub_tag_q[QueueSlotW-1:0])),
      .wdata_i(job_wdata),
      .ren_i  (rd_valid_s1_q),
      .raddr_i(rd_entry_s1_q),
      .rdata_o(rd_job_s2)
  );

  // job read port
  assign rd_gnt_ing = ing_desc_rd_req_i && (!qrd_desc_rd_req_i || rd_last_q == ClientQrd);
  assign rd_gnt_qrd = qrd_desc_rd_req_i && !rd_gnt_ing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_last_q     <= ClientQrd;
      rd_valid_s1_q <= 1'b0;
      rd_valid_s2_q <= 1'b0;
    end else begin
      rd_valid_s1_q <= rd_gnt_ing || rd_gnt_qrd;
      rd_valid_s2_q <= rd_valid_s1_q;
      if (rd_gnt_ing) begin
        rd_last_q <= ClientIng;
      end else if (rd_gnt_qrd) begin
        rd_last_q <= ClientQrd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_gnt_ing) begin
      rd_client_s1_q <= ClientIng;
      rd_entry_s1_q  <= entry_of(ing_desc_rd_tenant_i, ing_desc_rd_tag_i[QueueSlotW-1:0]);
    end else if (rd_gnt_qrd) begin
      rd_client_s1_q <= ClientQrd;
      rd_entry_s1_q  <= entry_of(qrd_desc_rd_tenant_i, qrd_desc_rd_tag_i[QueueSlotW-1:0]);
    end
    if (rd_valid_s1_q) begin
      rd_client_s2_q <= rd_client_s1_q;
    end
  end

  assign desc_ing_rd_gnt_o   = rd_gnt_ing;
  assign desc_qrd_rd_gnt_o   = rd_gnt_qrd;
  assign desc_ing_rd_valid_o = rd_valid_s2_q && rd_client_s2_q == ClientIng;
  assign desc_qrd_rd_valid_o = rd_valid_s2_q && rd_client_s2_q == ClientQrd;
  assign desc_ing_rd_job_o   = rd_job_s2;
  assign desc_qrd_rd_job_o   = rd_job_s2;

  // close records, written by closes and by malformed submits
  always_comb begin
    close_wen   = close_take || (sub_write && sub_malformed);
    close_waddr = entry_of(ing_desc_close_i.tenant, ing_desc_close_i.tag[QueueSlotW-1:0]);
    close_wdata = '{accepted: ing_desc_close_i.accepted, fault: ing_desc_close_i.fault};
    if (sub_write) begin
      close_waddr = entry_of(sub_tenant_q, sub_tag_q[QueueSlotW-1:0]);
      close_wdata = '{accepted: '0, fault: sub_fault_q};
    end
  end

  spt_ram_1r1w #(
      .Depth(QueueEntries),
      .Width($bits(close_info_t))
  ) u_close_ram (
      .clk    (clk),
      .wen_i  (close_wen),
      .waddr_i(close_waddr),
      .wdata_i(close_wdata),
      .ren_i  (load_any),
      .raddr_i(entry_of(load_pick, head_q[load_pick][QueueSlotW-1:0])),
      .rdata_o(close_rdata)
  );

  // next queue state
  always_comb begin
    next_tag_d    = next_tag_q;
    head_d        = head_q;
    closed_d      = closed_q;
    malformed_d   = malformed_q;
    apri_d        = apri_q;
    head_loaded_d = head_loaded_q;
    sent_valid_d  = sent_valid_q;
    sent_tag_d    = sent_tag_q;
    sent_count_d  = sent_count_q;

    // accepted submit
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (sub_write_tenant[t]) begin
        next_tag_d[t] = next_tag_q[t] + 1'b1;
        if (sub_desc_q.apri) begin
          apri_d[t] = apri_q[t] | sub_slot_onehot_q;
        end
        if (sub_malformed) begin
          closed_d[t]    = closed_q[t] | sub_slot_onehot_q;
          malformed_d[t] = malformed_q[t] | sub_slot_onehot_q;
        end
      end
    end

    // close from the ingress
    if (close_take) begin
      closed_d[ing_desc_close_i.tenant][ing_desc_close_i.tag[QueueSlotW-1:0]] = 1'b1;
    end

    // head record arrives
    if (load_take) begin
      head_loaded_d[load_tenant_q] = 1'b1;
    end

    // completion of a head job
    if (done_any) begin
      head_d[done_pick] = head_q[done_pick] + 1'b1;
      head_loaded_d[done_pick] = 1'b0;
      closed_d[done_pick][head_q[done_pick][QueueSlotW-1:0]] = 1'b0;
      malformed_d[done_pick][head_q[done_pick][QueueSlotW-1:0]] = 1'b0;
      apri_d[done_pick][head_q[done_pick][QueueSlotW-1:0]] = 1'b0;
      if (sent_tag_q[done_pick] == head_q[done_pick]) begin
        sent_valid_d[done_pick] = 1'b0;
      end
    end

    // element sent
    if (sent_take) begin
      if (sent_valid_q[egr_desc_sent_tenant_i] &&
          sent_tag_q[egr_desc_sent_tenant_i] == egr_desc_sent_tag_i) begin
        sent_count_d[egr_desc_sent_tenant_i] = sent_count_q[egr_desc_sent_tenant_i] + 1'b1;
      end else begin
        sent_count_d[egr_desc_sent_tenant_i] = accept_t'(1);
      end
      sent_valid_d[egr_desc_sent_tenant_i] = 1'b1;
      sent_tag_d[egr_desc_sent_tenant_i]   = egr_desc_sent_tag_i;
    end

    // tenant flush drops the queue and keeps the tag counter
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (flush[t]) begin
        head_d[t]        = next_tag_d[t];
        closed_d[t]      = '0;
        malformed_d[t]   = '0;
        apri_d[t]        = '0;
        head_loaded_d[t] = 1'b0;
        sent_valid_d[t]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q    <= '0;
      head_q        <= '0;
      closed_q      <= '0;
      malformed_q   <= '0;
      apri_q        <= '0;
      head_loaded_q <= '0;
      sent_valid_q  <= '0;
      sent_tag_q    <= '0;
      sent_count_q  <= '0;
      load_valid_q  <= 1'b0;
      load_tenant_q <= '0;
      load_last_q   <= '0;
      done_last_q   <= '0;
      flush_done_q  <= '0;
    end else begin
      next_tag_q    <= next_tag_d;
      head_q        <= head_d;
      closed_q      <= closed_d;
      malformed_q   <= malformed_d;
      apri_q        <= apri_d;
      head_loaded_q <= head_loaded_d;
      sent_valid_q  <= sent_valid_d;
      sent_tag_q    <= sent_tag_d;
      sent_count_q  <= sent_count_d;
      load_valid_q  <= load_any;
      if (load_any) begin
        load_tenant_q <= load_pick;
        load_last_q   <= load_pick;
      end
      if (done_any) begin
        done_last_q <= done_pick;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        flush_done_q[t] <= flush[t] && !(sub_state_q != SubIdle && sub_tenant_onehot_q[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      head_accepted_q[load_tenant_q] <= close_rdata.accepted;
      head_fault_q[load_tenant_q]    <= close_rdata.fault;
    end
  end

  // event outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_any;
      fault_valid_q <= (sub_write && sub_malformed) ||
          (close_take && ing_desc_close_i.fault != FaultNone);
    end
  end

  always_ff @(posedge clk) begin
    if (done_any) begin
      done_tenant_q <= done_pick;
      done_tag_q    <= head_q[done_pick];
      done_fault_q  <= head_fault_q[done_pick];
    end
    if (sub_write) begin
      fault_tenant_q <= sub_tenant_q;
      fault_tag_q    <= sub_tag_q;
      fault_code_q   <= sub_fault_q;
    end else if (close_take) begin
      fault_tenant_q <= ing_desc_close_i.tenant;
      fault_tag_q    <= ing_desc_close_i.tag;
      fault_code_q   <= ing_desc_close_i.fault;
    end
  end

  assign desc_csr_submit_done_o  = sub_done_q;
  assign desc_csr_submit_ok_o    = sub_ok_q;
  assign desc_csr_done_valid_o   = done_valid_q;
  assign desc_csr_done_tenant_o  = done_tenant_q;
  assign desc_csr_done_tag_o     = done_tag_q;
  assign desc_csr_done_fault_o   = done_fault_q;
  assign desc_csr_fault_valid_o  = fault_valid_q;
  assign desc_csr_fault_tenant_o = fault_tenant_q;
  assign desc_csr_fault_tag_o    = fault_tag_q;
  assign desc_csr_fault_code_o   = fault_code_q;
  assign desc_csr_flush_done_o   = flush_done_q;
  assign desc_ing_next_tag_o     = next_tag_q;
  assign desc_ing_malformed_o    = malformed_q;
  assign desc_ing_apri_o         = apri_q;
  assign desc_csr_next_tag_o     = next_tag_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      desc_csr_queue_count_o[t] = QueueCountW'(queue_count[t]);
    end
  end

endmodule

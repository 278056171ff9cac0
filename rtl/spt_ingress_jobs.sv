module spt_ingress_jobs
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter int unsigned Streams = 3
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic         [NumTenants-1:0]                 flush_i,
    input  logic         [NumTenants-1:0][      TagW-1:0] desc_ing_next_tag_i,
    input  logic         [NumTenants-1:0][QueueDepth-1:0] desc_ing_malformed_i,
    input  logic         [NumTenants-1:0][QueueDepth-1:0] desc_ing_apri_i,
    output spt_tag_t     [NumTenants-1:0]                 next_tag_o,
    output logic                                          learn_valid_o,
    output spt_tenant_t                                   learn_tenant_o,
    output spt_tag_t                                      learn_tag_o,
    output logic                                          learn_malformed_o,
    output spt_job_t                                      learn_job_o,
    output logic                                          ing_desc_rd_req_o,
    output spt_tenant_t                                   ing_desc_rd_tenant_o,
    output spt_tag_t                                      ing_desc_rd_tag_o,
    input  logic                                          desc_ing_rd_gnt_i,
    input  logic                                          desc_ing_rd_valid_i,
    input  spt_job_t                                      desc_ing_rd_job_i,
    input  logic         [   Streams-1:0][           1:0] rec_valid_i,
    input  spt_ing_rec_t [   Streams-1:0][           1:0] rec_i,
    output spt_tag_t     [   Streams-1:0][NumTenants-1:0] closed_pos_o,
    input  logic         [NumTenants-1:0]                 lookup_req_i,
    input  spt_tag_t     [NumTenants-1:0]                 lookup_tag_i,
    output logic         [NumTenants-1:0]                 lookup_take_o,
    output logic                                          lookup_valid_o,
    output spt_tenant_t                                   lookup_tenant_o,
    output spt_tag_t                                      lookup_tag_o,
    output logic         [    CountW-1:0]                 lookup_count_o,
    output logic                                          ing_desc_close_valid_o,
    output spt_close_t                                    ing_desc_close_o,
    output logic         [NumTenants-1:0]                 idle_o
);

  localparam int unsigned BankAddrW = TenantW + QueueSlotW - 1;
  localparam int unsigned RecDataW = $bits(spt_ing_rec_data_t);
  // the a-priori stream is the last, and the channel lookup uses the channel stream's records
  localparam int unsigned ApriStream = Streams - 1;
  localparam int unsigned LookupStream = 1;

  // The close and lookup picks are one-hot grants formed side by side rather than a search from
  // the last pick, and they select each tenant's fields last, because their requests arrive late
  // (the flush bits) and the picks drive the read address of eight record macros.
  function automatic logic [NumTenants-1:0] rr_grant(logic [NumTenants-1:0] request,
                                                     spt_tenant_t last);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      spt_tenant_t between;
      logic        blocked;
      between = spt_tenant_t'(t) - last - 1'b1;
      blocked = 1'b0;
      for (int unsigned d = 1; d < NumTenants; d++) begin
        blocked |= TenantW'(d) <= between && request[spt_tenant_t'(t-d)];
      end
      rr_grant[t] = request[t] && !blocked;
    end
  endfunction

  // submitted jobs as seen by the ingress
  spt_tag_t [NumTenants-1:0]                 next_tag_q;
  logic     [NumTenants-1:0][QueueDepth-1:0] malformed_q;
  logic     [NumTenants-1:0][QueueDepth-1:0] apri_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q  <= '0;
      malformed_q <= '0;
      apri_q      <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        next_tag_q[t] <= desc_ing_next_tag_i[t];
        if (desc_ing_next_tag_i[t] != next_tag_q[t]) begin
          malformed_q[t][next_tag_q[t][QueueSlotW-1:0]] <=
              desc_ing_malformed_i[t][next_tag_q[t][QueueSlotW-1:0]];
          apri_q[t][next_tag_q[t][QueueSlotW-1:0]] <=
              desc_ing_apri_i[t][next_tag_q[t][QueueSlotW-1:0]];
        end
      end
    end
  end

  assign next_tag_o = next_tag_q;

  // Every submitted job is read once, in tag order per tenant, and handed to every tracker as it
  // is learnt. A malformed job is learnt without a read.
  spt_tag_t    [NumTenants-1:0] known_q;
  logic        [NumTenants-1:0] learn_pend_q;
  logic        [NumTenants-1:0] learn_new;
  logic        [NumTenants-1:0] learn_bad;
  logic        [NumTenants-1:0] fetch_want;
  logic                         req_q;
  spt_tenant_t                  req_tenant_q;
  spt_tag_t                     req_tag_q;
  spt_tenant_t                  req_last_q;
  logic                         req_load;
  logic                         req_pick_found;
  spt_tenant_t                  req_pick;
  logic                         fetch_s1_q;
  spt_tenant_t                  fetch_s1_tenant_q;
  logic                         fetch_s2_q;
  spt_tenant_t                  fetch_s2_tenant_q;
  logic                         ret_ok;
  logic                         skip_found;
  spt_tenant_t                  skip_pick;
  logic                         learn_valid_q;
  spt_tenant_t                  learn_tenant_q;
  spt_tag_t                     learn_tag_q;
  logic                         learn_malformed_q;
  spt_job_t                     learn_job_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      learn_new[t]  = !flush_i[t] && known_q[t] != next_tag_q[t];
      learn_bad[t]  = malformed_q[t][known_q[t][QueueSlotW-1:0]];
      fetch_want[t] = learn_new[t] && !learn_bad[t] && !learn_pend_q[t];
    end
  end

  assign req_load = !req_q || desc_ing_rd_gnt_i;

  always_comb begin
    req_pick_found = 1'b0;
    req_pick = '0;
    for (int unsigned k = 1; k <= NumTenants; k++) begin
      spt_tenant_t t;
      t = req_last_q + TenantW'(k);
      if (!req_pick_found && fetch_want[t]) begin
        req_pick_found = 1'b1;
        req_pick = t;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q        <= 1'b0;
      req_tenant_q <= '0;
      req_tag_q    <= '0;
      req_last_q   <= '0;
      fetch_s1_q   <= 1'b0;
      fetch_s2_q   <= 1'b0;
    end else begin
      if (req_load) begin
        req_q <= req_pick_found;
        if (req_pick_found) begin
          req_tenant_q <= req_pick;
          req_tag_q    <= known_q[req_pick];
          req_last_q   <= req_pick;
        end
      end
      fetch_s1_q <= req_q && desc_ing_rd_gnt_i;
      fetch_s2_q <= fetch_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (req_q && desc_ing_rd_gnt_i) begin
      fetch_s1_tenant_q <= req_tenant_q;
    end
    if (fetch_s1_q) begin
      fetch_s2_tenant_q <= fetch_s1_tenant_q;
    end
  end

  assign ing_desc_rd_req_o    = req_q;
  assign ing_desc_rd_tenant_o = req_tenant_q;
  assign ing_desc_rd_tag_o    = req_tag_q;

  // a returned job is learnt at once, and a malformed one when no job returns
  assign ret_ok = fetch_s2_q && desc_ing_rd_valid_i && !flush_i[fetch_s2_tenant_q];

  always_comb begin
    skip_found = 1'b0;
    skip_pick  = '0;
    for (int k = NumTenants - 1; k >= 0; k--) begin
      if (learn_new[k] && learn_bad[k]) begin
        skip_found = 1'b1;
        skip_pick  = spt_tenant_t'(k);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q       <= '0;
      learn_pend_q  <= '0;
      learn_valid_q <= 1'b0;
    end else begin
      learn_valid_q <= ret_ok || skip_found;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          known_q[t]      <= next_tag_q[t];
          learn_pend_q[t] <= 1'b0;
        end else begin
          if (req_load && req_pick_found && req_pick == spt_tenant_t'(t)) begin
            learn_pend_q[t] <= 1'b1;
          end else if (ret_ok && fetch_s2_tenant_q == spt_tenant_t'(t)) begin
            learn_pend_q[t] <= 1'b0;
          end
          if (ret_ok ? fetch_s2_tenant_q == spt_tenant_t'(t) :
                       skip_found && skip_pick == spt_tenant_t'(t)) begin
            known_q[t] <= known_q[t] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ret_ok) begin
      learn_tenant_q    <= fetch_s2_tenant_q;
      learn_tag_q       <= known_q[fetch_s2_tenant_q];
      learn_malformed_q <= 1'b0;
      learn_job_q       <= desc_ing_rd_job_i;
    end else if (skip_found) begin
      learn_tenant_q    <= skip_pick;
      learn_tag_q       <= known_q[skip_pick];
      learn_malformed_q <= 1'b1;
    end
  end

  assign learn_valid_o     = learn_valid_q;
  assign learn_tenant_o    = learn_tenant_q;
  assign learn_tag_o       = learn_tag_q;
  assign learn_malformed_o = learn_malformed_q;
  assign learn_job_o       = learn_job_q;

  // jobs that the close emitter passes in this cycle
  spt_tag_t          [NumTenants-1:0]                                 close_pos_q;
  logic              [NumTenants-1:0]                                 close_skip;
  logic              [NumTenants-1:0]                                 close_grant;
  logic                                                               close_found;
  spt_tenant_t                                                        close_tenant;
  spt_tag_t                                                           close_tag;
  spt_tag_t                                                           emit_tag;
  logic                                                               close_apri;
  logic              [NumTenants-1:0]                                 close_passed;
  logic              [NumTenants-1:0]                                 close_unflagged;

  // close records, written in the cycle after they arrive
  spt_tag_t          [   Streams-1:0][NumTenants-1:0]                 closed_pos_q;
  logic              [   Streams-1:0][           1:0]                 rec_valid_q;
  spt_ing_rec_t      [   Streams-1:0][           1:0]                 rec_q;
  logic              [   Streams-1:0][NumTenants-1:0]                 bank_next_q;
  logic              [   Streams-1:0][NumTenants-1:0][QueueDepth-1:0] bank_q;
  logic              [   Streams-1:0]                                 rec_ren;
  logic              [ BankAddrW-1:0]                                 rec_raddr       [Streams];
  logic              [   Streams-1:0]                                 rec_rbank;
  logic              [   Streams-1:0]                                 rec_rbank_q;
  logic              [   Streams-1:0]                                 rec_rhalf;
  logic              [   Streams-1:0]                                 rec_rhalf_q;
  spt_ing_rec_data_t [   Streams-1:0]                                 rec_rdata;

  // A job without a close record on a stream (malformed on every stream, unflagged on the
  // a-priori stream) is passed by that stream's closed position when the emitter passes it.
  // Otherwise a run of 128 such jobs would wrap the tag window and show the next job as closed.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      close_passed[t] = close_grant[t] || close_skip[t];
      close_unflagged[t] = close_passed[t] &&
          (malformed_q[t][close_pos_q[t][QueueSlotW-1:0]] ||
           !apri_q[t][close_pos_q[t][QueueSlotW-1:0]]);
    end
  end

  // A beat can close two jobs, so each stream has two record banks and a tenant's records take
  // them in turn, and both records of a cycle are written at once. A bank word holds the records
  // of a slot pair in its two halves, written by mask, because both slots of a pair can be live in
  // one bank at the wrap of the tags.
  for (genvar s = 0; s < Streams; s++) begin : gen_stream

    logic [1:0] keep;
    logic [1:0] rec_bank;
    spt_tenant_t rec_tenant;
    logic [1:0] bank_wen;
    logic [1:0][BankAddrW-1:0] bank_waddr;
    logic [1:0][2*RecDataW-1:0] bank_wdata;
    logic [1:0][2*RecDataW-1:0] bank_wmask;
    logic [1:0][2*RecDataW-1:0] bank_rdata;
    logic [2*RecDataW-1:0] half_rdata;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rec_valid_q[s] <= '0;
      end else begin
        for (int unsigned r = 0; r < 2; r++) begin
          rec_valid_q[s][r] <= rec_valid_i[s][r] && !flush_i[rec_i[s][r].tenant];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned r = 0; r < 2; r++) begin
        if (rec_valid_i[s][r]) begin
          rec_q[s][r] <= rec_i[s][r];
        end
      end
    end

    // a second record comes only behind a first of the same tenant
    assign rec_tenant = rec_q[s][0].tenant;

    always_comb begin
      for (int unsigned r = 0; r < 2; r++) begin
        keep[r] = rec_valid_q[s][r] && !flush_i[rec_tenant];
      end
      rec_bank[0] = bank_next_q[s][rec_tenant];
      rec_bank[1] = !bank_next_q[s][rec_tenant];

      for (int unsigned b = 0; b < 2; b++) begin
        spt_ing_rec_t rec;
        rec = rec_bank[0] == 1'(b) ? rec_q[s][0] : rec_q[s][1];
        bank_wen[b] = rec_bank[0] == 1'(b) ? keep[0] : keep[1];
        bank_waddr[b] = {rec.tenant, rec.tag[QueueSlotW-1:1]};
        bank_wdata[b] = {2{rec.fault, rec.rank, rec.count}};
        bank_wmask[b] = rec.tag[0] ? {{RecDataW{1'b1}}, {RecDataW{1'b0}}} :
            {{RecDataW{1'b0}}, {RecDataW{1'b1}}};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_next_q[s]  <= '0;
        closed_pos_q[s] <= '0;
      end else begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          if (flush_i[t]) begin
            bank_next_q[s][t]  <= 1'b0;
            closed_pos_q[s][t] <= next_tag_q[t];
          end else if (keep[0] && rec_tenant == spt_tenant_t'(t)) begin
            bank_next_q[s][t]  <= bank_next_q[s][t] ^ !keep[1];
            closed_pos_q[s][t] <= (keep[1] ? rec_q[s][1].tag : rec_q[s][0].tag) + 1'b1;
          end else if (closed_pos_q[s][t] == close_pos_q[t] &&
                       (s == ApriStream ? close_unflagged[t] : close_skip[t])) begin
            closed_pos_q[s][t] <= close_pos_q[t] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned r = 0; r < 2; r++) begin
        if (keep[r]) begin
          bank_q[s][rec_tenant][rec_q[s][r].tag[QueueSlotW-1:0]] <= rec_bank[r];
        end
      end
    end

    for (genvar b = 0; b < 2; b++) begin : gen_bank
      spt_ram_1r1w #(
          .Depth(NumTenants * QueueDepth / 2),
          .Width(2 * RecDataW)
      ) u_rec_ram (
          .clk    (clk),
          .wen_i  (bank_wen[b]),
          .waddr_i(bank_waddr[b]),
          .wdata_i(bank_wdata[b]),
          .wmask_i(bank_wmask[b]),
          .ren_i  (rec_ren[s]),
          .raddr_i(rec_raddr[s]),
          .rdata_o(bank_rdata[b])
      );
    end

    always_ff @(posedge clk) begin
      if (rec_ren[s]) begin
        rec_rbank_q[s] <= rec_rbank[s];
        rec_rhalf_q[s] <= rec_rhalf[s];
      end
    end

    assign half_rdata   = bank_rdata[rec_rbank_q[s]];
    assign rec_rdata[s] = spt_ing_rec_data_t'(half_rdata[rec_rhalf_q[s]*RecDataW+:RecDataW]);

  end

  assign closed_pos_o = closed_pos_q;

  // close emitter in tag order per tenant
  logic        [NumTenants-1:0] close_ready;
  spt_tenant_t                  close_last_q;
  logic                         emit_s1_q;
  spt_tenant_t                  emit_s1_tenant_q;
  spt_tag_t                     emit_s1_tag_q;
  logic                         emit_s1_apri_q;
  logic                         emit_s2_q;
  spt_close_t                   emit_s2_q_data;
  logic        [    CountW-1:0] merged_count;
  spt_fault_e                   merged_fault;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic all_closed;
      // an unflagged job was closed on the a-priori stream at submit
      all_closed = 1'b1;
      for (int unsigned s = 0; s < Streams; s++) begin
        all_closed &= tag_older(close_pos_q[t], closed_pos_q[s][t]) ||
            (s == ApriStream && !apri_q[t][close_pos_q[t][QueueSlotW-1:0]]);
      end
      close_skip[t]  = !flush_i[t] && close_pos_q[t] != next_tag_q[t] &&
          malformed_q[t][close_pos_q[t][QueueSlotW-1:0]];
      close_ready[t] = close_pos_q[t] != next_tag_q[t] &&
          !malformed_q[t][close_pos_q[t][QueueSlotW-1:0]] && all_closed && !flush_i[t];
    end
  end

  // The emit stage takes the tag through a selection of its own, because close_tag drives the read
  // address of sixteen macros.
  always_comb begin
    close_grant  = rr_grant(close_ready, close_last_q);
    close_found  = |close_ready;
    close_tenant = '0;
    close_tag    = '0;
    close_apri   = 1'b0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      close_tenant |= close_grant[t] ? spt_tenant_t'(t) : '0;
      close_tag |= close_grant[t] ? close_pos_q[t] : '0;
      close_apri |= close_grant[t] && apri_q[t][close_pos_q[t][QueueSlotW-1:0]];
    end
    emit_tag = close_pos_q[0];
    for (int unsigned t = 1; t < NumTenants; t++) begin
      if (close_grant[t]) begin
        emit_tag = close_pos_q[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pos_q  <= '0;
      close_last_q <= '0;
    end else begin
      if (close_found) begin
        close_last_q <= close_tenant;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          close_pos_q[t] <= next_tag_q[t];
        end else if (close_grant[t] || close_skip[t]) begin
          close_pos_q[t] <= close_pos_q[t] + 1'b1;
        end
      end
    end
  end

  // the lookup takes the last stream's read port when the emitter leaves it idle
  logic                         lookup_found;
  logic        [NumTenants-1:0] lookup_grant;
  spt_tenant_t                  lookup_pick;
  spt_tag_t                     lookup_tag;
  spt_tenant_t                  lookup_last_q;
  logic                         lookup_s1_q;
  spt_tenant_t                  lookup_s1_tenant_q;
  spt_tag_t                     lookup_s1_tag_q;

  always_comb begin
    lookup_grant = rr_grant(lookup_req_i & ~flush_i, lookup_last_q);
    lookup_found = |(lookup_req_i & ~flush_i);
    lookup_pick  = '0;
    lookup_tag   = '0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      lookup_pick |= lookup_grant[t] ? spt_tenant_t'(t) : '0;
      lookup_tag |= lookup_grant[t] ? lookup_tag_i[t] : '0;
    end
    lookup_take_o = close_found ? '0 : lookup_grant;
  end

  // The lookup stream's address is formed per tenant, apart from the close address, because that
  // one already drives the macros of the other streams. Each tenant's bank bits are selected from
  // flops before the grant picks one.
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      rec_ren[s]   = close_found;
      rec_raddr[s] = {close_tenant, close_tag[QueueSlotW-1:1]};
      rec_rhalf[s] = close_tag[0];
      rec_rbank[s] = 1'b0;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        rec_rbank[s] |= close_grant[t] && bank_q[s][t][close_pos_q[t][QueueSlotW-1:0]];
      end
    end
    rec_ren[LookupStream]   = close_found || lookup_found;
    rec_raddr[LookupStream] = '0;
    rec_rhalf[LookupStream] = 1'b0;
    rec_rbank[LookupStream] = 1'b0;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      if (close_grant[t]) begin
        rec_raddr[LookupStream] |= {spt_tenant_t'(t), close_pos_q[t][QueueSlotW-1:1]};
        rec_rhalf[LookupStream] |= close_pos_q[t][0];
        rec_rbank[LookupStream] |= bank_q[LookupStream][t][close_pos_q[t][QueueSlotW-1:0]];
      end else if (lookup_take_o[t]) begin
        rec_raddr[LookupStream] |= {spt_tenant_t'(t), lookup_tag_i[t][QueueSlotW-1:1]};
        rec_rhalf[LookupStream] |= lookup_tag_i[t][0];
        rec_rbank[LookupStream] |= bank_q[LookupStream][t][lookup_tag_i[t][QueueSlotW-1:0]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_last_q <= '0;
      lookup_s1_q   <= 1'b0;
    end else begin
      lookup_s1_q <= lookup_found && !close_found;
      if (lookup_found && !close_found) begin
        lookup_last_q <= lookup_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_found && !close_found) begin
      lookup_s1_tenant_q <= lookup_pick;
      lookup_s1_tag_q    <= lookup_tag;
    end
  end

  assign lookup_valid_o  = lookup_s1_q;
  assign lookup_tenant_o = lookup_s1_tenant_q;
  assign lookup_tag_o    = lookup_s1_tag_q;
  assign lookup_count_o  = rec_rdata[LookupStream].count;

  // accepted count is the least over the streams, and the fault is the one of lowest rank, the
  // first stream on a tie
  always_comb begin
    logic             fault_found;
    logic [RankW-1:0] fault_rank;
    merged_count = rec_rdata[0].count;
    merged_fault = rec_rdata[0].fault;
    fault_found  = rec_rdata[0].fault != FaultNone;
    fault_rank   = rec_rdata[0].rank;
    for (int unsigned s = 1; s < Streams; s++) begin
      if (s != ApriStream || emit_s1_apri_q) begin
        if (rec_rdata[s].count < merged_count) begin
          merged_count = rec_rdata[s].count;
        end
        if (rec_rdata[s].fault != FaultNone && (!fault_found || rec_rdata[s].rank < fault_rank)) begin
          fault_found  = 1'b1;
          fault_rank   = rec_rdata[s].rank;
          merged_fault = rec_rdata[s].fault;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s1_q <= 1'b0;
      emit_s2_q <= 1'b0;
    end else begin
      emit_s1_q <= close_found;
      emit_s2_q <= emit_s1_q && !flush_i[emit_s1_tenant_q];
    end
  end

  always_ff @(posedge clk) begin
    if (close_found) begin
      emit_s1_tenant_q <= close_tenant;
      emit_s1_tag_q    <= emit_tag;
      emit_s1_apri_q   <= close_apri;
    end
    if (emit_s1_q) begin
      emit_s2_q_data <= '{
          tenant: emit_s1_tenant_q,
          tag: emit_s1_tag_q,
          accepted: merged_count,
          fault: merged_fault
      };
    end
  end

  assign ing_desc_close_valid_o = emit_s2_q && !flush_i[emit_s2_q_data.tenant];
  assign ing_desc_close_o       = emit_s2_q_data;

  // nothing of the tenant left in flight
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned s = 0; s < Streams; s++) begin
        busy |= rec_valid_q[s][0] && rec_q[s][0].tenant == spt_tenant_t'(t);
      end
      busy |= req_q && req_tenant_q == spt_tenant_t'(t);
      busy |= fetch_s1_q && fetch_s1_tenant_q == spt_tenant_t'(t);
      busy |= fetch_s2_q && fetch_s2_tenant_q == spt_tenant_t'(t);
      busy |= learn_valid_q && learn_tenant_q == spt_tenant_t'(t);
      busy |= emit_s1_q && emit_s1_tenant_q == spt_tenant_t'(t);
      busy |= emit_s2_q && emit_s2_q_data.tenant == spt_tenant_t'(t);
      busy |= lookup_s1_q && lookup_s1_tenant_q == spt_tenant_t'(t);
      idle_o[t] = !busy;
    end
  end

endmodule

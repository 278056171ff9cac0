module spt_ingress_track
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter bit FlaggedOnly = 1'b0,
    parameter bit FullJob     = 1'b0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [NumTenants-1:0] flush_i,
    input  spt_tag_t    [NumTenants-1:0] next_tag_i,
    input  logic                         learn_valid_i,
    input  spt_tenant_t                  learn_tenant_i,
    input  spt_tag_t                     learn_tag_i,
    input  logic                         learn_malformed_i,
    // verilator lint_off UNUSEDSIGNAL
    // a tracker without the whole job keeps only the fields that the classification reads
    input  spt_job_t                     learn_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [NumTenants-1:0] close_i,
    input  logic        [NumTenants-1:0] close_next_i,
    output logic        [NumTenants-1:0] cur_valid_o,
    output spt_tag_t    [NumTenants-1:0] cur_tag_o,
    output spt_job_t    [NumTenants-1:0] cur_job_o,
    output logic        [NumTenants-1:0] nxt_valid_o,
    output spt_tag_t    [NumTenants-1:0] nxt_tag_o,
    output spt_job_t    [NumTenants-1:0] nxt_job_o,
    output spt_tag_t    [NumTenants-1:0] pos_o,
    output logic        [NumTenants-1:0] busy_o
);

  localparam int unsigned JobW = FullJob ? $bits(spt_job_t) : $bits(spt_ing_job_t);
  localparam int unsigned EntryW = TagW + JobW;
  localparam int unsigned ListW = QueueSlotW + 1;
  localparam int unsigned ListAddrW = TenantW + QueueSlotW;

  typedef struct packed {
    spt_tag_t        tag;
    logic [JobW-1:0] job;
  } entry_t;

  // upcoming jobs per tenant, the ingest job first
  entry_t   [NumTenants-1:0][TrackWindow-1:0] win_q;
  logic     [NumTenants-1:0][TrackCountW-1:0] count_q;
  logic     [NumTenants-1:0][      ListW-1:0] wr_q;
  logic     [NumTenants-1:0][      ListW-1:0] rd_q;
  spt_tag_t [NumTenants-1:0]                  known_q;
  spt_tag_t [NumTenants-1:0]                  base_q;
  spt_tag_t [NumTenants-1:0]                  pos_q;

  // stored job fields
  logic     [      JobW-1:0]                  learn_bits;
  spt_job_t [NumTenants-1:0]                  cur_job;
  spt_job_t [NumTenants-1:0]                  nxt_job;

  if (FullJob) begin : gen_full
    assign learn_bits = learn_job_i;
    for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
      assign cur_job[t] = spt_job_t'(win_q[t][0].job);
      assign nxt_job[t] = spt_job_t'(win_q[t][1].job);
    end
  end else begin : gen_narrow
    spt_ing_job_t learn_fields;

    assign learn_fields = '{
            apri: learn_job_i.desc.apri,
            elems: learn_job_i.desc.elems,
            group: learn_job_i.desc.group,
            layers: learn_job_i.desc.layers,
            qam: learn_job_i.desc.qam
        };
    assign learn_bits = learn_fields;

    for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
      spt_ing_job_t cur_fields;
      spt_ing_job_t nxt_fields;

      assign cur_fields = spt_ing_job_t'(win_q[t][0].job);
      assign nxt_fields = spt_ing_job_t'(win_q[t][1].job);

      always_comb begin
        cur_job[t]             = '0;
        cur_job[t].desc.apri   = cur_fields.apri;
        cur_job[t].desc.elems  = cur_fields.elems;
        cur_job[t].desc.group  = cur_fields.group;
        cur_job[t].desc.layers = cur_fields.layers;
        cur_job[t].desc.qam    = cur_fields.qam;
        nxt_job[t]             = '0;
        nxt_job[t].desc.apri   = nxt_fields.apri;
        nxt_job[t].desc.elems  = nxt_fields.elems;
        nxt_job[t].desc.group  = nxt_fields.group;
        nxt_job[t].desc.layers = nxt_fields.layers;
        nxt_job[t].desc.qam    = nxt_fields.qam;
      end
    end
  end

  // a learnt job that this stream carries
  logic   learn_ok;
  logic   learn_use;
  entry_t learn_entry;

  assign learn_ok = learn_valid_i && !flush_i[learn_tenant_i];
  assign learn_use = learn_ok && !learn_malformed_i && (!FlaggedOnly || learn_job_i.desc.apri);
  assign learn_entry = '{tag: learn_tag_i, job: learn_bits};

  // A learnt job goes straight into the window when nothing of the tenant waits in the list, and
  // into the list otherwise, so the window always holds the oldest jobs.
  logic [NumTenants-1:0]      list_empty;
  logic [NumTenants-1:0]      bypass;
  logic [NumTenants-1:0][1:0] inflight;
  logic                       list_wen;
  logic [QueueSlotW-1:0]      list_wr;

  for (genvar t = 0; t < NumTenants; t++) begin : gen_bypass
    assign list_empty[t] = rd_q[t] == wr_q[t];
    assign bypass[t] = learn_use && learn_tenant_i == spt_tenant_t'(t) && list_empty[t] &&
        inflight[t] == '0 && count_q[t] != TrackCountW'(TrackWindow);
  end

  assign list_wen = learn_use && !bypass[learn_tenant_i];
  assign list_wr  = wr_q[learn_tenant_i][QueueSlotW-1:0];

  // The list refills the window with up to two jobs a cycle, so that it keeps up with a beat that
  // closes two jobs in every cycle. Entries alternate between two banks, and the two oldest entries
  // of a tenant are always in different banks. One tenant reads in a cycle, round-robin over those
  // with window room, and the read is decided from registers only.
  logic        [NumTenants-1:0][          1:0] read_count;
  logic        [NumTenants-1:0]                read_want;
  logic                                        read_found;
  spt_tenant_t                                 read_pick;
  spt_tenant_t                                 read_last_q;
  logic                                        read_valid_q;
  spt_tenant_t                                 read_tenant_q;
  logic        [           1:0]                read_count_q;
  logic                                        read_bank_q;
  logic        [QueueSlotW-1:0]                read_first;
  logic        [QueueSlotW-2:0]                read_second_row;
  logic        [           1:0]                bank_ren;
  logic        [           1:0][ListAddrW-2:0] bank_raddr;
  logic        [           1:0][   EntryW-1:0] bank_rdata;
  entry_t                                      read_entry_first;
  entry_t                                      read_entry_second;

  for (genvar t = 0; t < NumTenants; t++) begin : gen_want
    logic [      ListW-1:0] waiting;
    logic [TrackCountW-1:0] room;

    assign inflight[t] = read_valid_q && read_tenant_q == spt_tenant_t'(t) ? read_count_q : 2'd0;
    assign waiting = wr_q[t] - rd_q[t];
    assign room = TrackCountW'(TrackWindow) - count_q[t] - TrackCountW'(inflight[t]);

    always_comb begin
      read_count[t] = 2'd2;
      if (waiting < ListW'(2)) begin
        read_count[t] = 2'(waiting);
      end
      if (room < TrackCountW'(read_count[t])) begin
        read_count[t] = 2'(room);
      end
    end

    assign read_want[t] = !flush_i[t] && read_count[t] != '0;
  end

  always_comb begin
    read_found = 1'b0;
    read_pick  = '0;
    for (int unsigned k = 1; k <= NumTenants; k++) begin
      spt_tenant_t t;
      t = read_last_q + TenantW'(k);
      if (!read_found && read_want[t]) begin
        read_found = 1'b1;
        read_pick  = t;
      end
    end
  end

  // the second entry is in the same row of the other bank, or in the next row of bank 0
  assign read_first      = rd_q[read_pick][QueueSlotW-1:0];
  assign read_second_row = read_first[QueueSlotW-1:1] + (QueueSlotW - 1)'(read_first[0]);

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (read_first[0] == 1'(b)) begin
        bank_ren[b]   = read_found;
        bank_raddr[b] = {read_pick, read_first[QueueSlotW-1:1]};
      end else begin
        bank_ren[b]   = read_found && read_count[read_pick] == 2'd2;
        bank_raddr[b] = {read_pick, read_second_row};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_last_q   <= '0;
      read_valid_q  <= 1'b0;
      read_tenant_q <= '0;
      read_count_q  <= '0;
      read_bank_q   <= 1'b0;
    end else begin
      read_valid_q <= read_found;
      if (read_found) begin
        read_last_q   <= read_pick;
        read_tenant_q <= read_pick;
        read_count_q  <= read_count[read_pick];
        read_bank_q   <= read_first[0];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    spt_ram_1r1w #(
        .Depth(NumTenants * QueueDepth / 2),
        .Width(EntryW)
    ) u_list_ram (
        .clk    (clk),
        .wen_i  (list_wen && list_wr[0] == 1'(b)),
        .waddr_i({learn_tenant_i, list_wr[QueueSlotW-1:1]}),
        .wdata_i(learn_entry),
        .ren_i  (bank_ren[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  assign read_entry_first  = entry_t'(bank_rdata[read_bank_q]);
  assign read_entry_second = entry_t'(bank_rdata[!read_bank_q]);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic     [            1:0] pops;
    logic     [TrackCountW-1:0] left;
    logic     [            1:0] pushes;
    entry_t                     push_first;
    entry_t   [TrackWindow-1:0] win_d;
    logic     [TrackCountW-1:0] count_d;
    spt_tag_t                   base_d;
    spt_tag_t                   known_d;
    logic                       here_learn;
    logic                       here_read;
    logic                       here_write;

    assign here_learn = learn_ok && learn_tenant_i == spt_tenant_t'(t);
    assign here_read = read_found && read_pick == spt_tenant_t'(t);
    assign here_write = list_wen && learn_tenant_i == spt_tenant_t'(t);

    // a close takes the ingest job, a second close its next job
    assign pops = close_i[t] ? (close_next_i[t] ? 2'd2 : 2'd1) : 2'd0;
    assign left = count_q[t] - TrackCountW'(pops);
    assign pushes = bypass[t] ? 2'd1 : inflight[t];
    assign push_first = bypass[t] ? learn_entry : read_entry_first;

    always_comb begin
      for (int unsigned k = 0; k < TrackWindow; k++) begin
        entry_t shifted;
        unique case (pops)
          2'd0:    shifted = win_q[t][k];
          2'd1:    shifted = k + 1 < TrackWindow ? win_q[t][(k+1)%TrackWindow] : push_first;
          default: shifted = k + 2 < TrackWindow ? win_q[t][(k+2)%TrackWindow] : push_first;
        endcase
        if (TrackCountW'(k) < left) begin
          win_d[k] = shifted;
        end else if (TrackCountW'(k) == left) begin
          win_d[k] = push_first;
        end else begin
          win_d[k] = read_entry_second;
        end
      end
      count_d = left + TrackCountW'(pushes);
      known_d = here_learn ? learn_tag_i + 1'b1 : known_q[t];
      base_d  = base_q[t];
      if (close_next_i[t]) begin
        base_d = win_q[t][1].tag + 1'b1;
      end else if (close_i[t]) begin
        base_d = win_q[t][0].tag + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[t] <= '0;
        wr_q[t]    <= '0;
        rd_q[t]    <= '0;
        known_q[t] <= '0;
        base_q[t]  <= '0;
        pos_q[t]   <= '0;
      end else if (flush_i[t]) begin
        count_q[t] <= '0;
        wr_q[t]    <= '0;
        rd_q[t]    <= '0;
        known_q[t] <= next_tag_i[t];
        base_q[t]  <= next_tag_i[t];
        pos_q[t]   <= next_tag_i[t];
      end else begin
        count_q[t] <= count_d;
        known_q[t] <= known_d;
        base_q[t]  <= base_d;
        if (here_write) begin
          wr_q[t] <= wr_q[t] + 1'b1;
        end
        if (here_read) begin
          rd_q[t] <= rd_q[t] + ListW'(read_count[t]);
        end
        // With the window empty, the position waits at the job after the last close while jobs
        // are still in the list or on their way, and then stands at the first job not learnt.
        if (count_d != '0) begin
          pos_q[t] <= win_d[0].tag;
        end else if (list_empty[t] && !here_write && !here_read) begin
          pos_q[t] <= known_d;
        end else begin
          pos_q[t] <= base_d;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned k = 0; k < TrackWindow; k++) begin
        if (!flush_i[t] && (pops != '0 || (pushes != '0 && TrackCountW'(k) == left) ||
                            (pushes == 2'd2 && TrackCountW'(k) == left + 1'b1))) begin
          win_q[t][k] <= win_d[k];
        end
      end
    end

    assign cur_valid_o[t] = count_q[t] != '0;
    assign cur_tag_o[t]   = win_q[t][0].tag;
    assign cur_job_o[t]   = cur_job[t];
    assign nxt_valid_o[t] = count_q[t] > TrackCountW'(1);
    assign nxt_tag_o[t]   = win_q[t][1].tag;
    assign nxt_job_o[t]   = nxt_job[t];
    assign pos_o[t]       = pos_q[t];
    assign busy_o[t]      = inflight[t] != '0;

  end

endmodule

module tb_spt_qrd;

  import spt_pkg::*;

  import "DPI-C" function void spt_qrd_ref_group(
    input int n,
    input int qam,
    input int nvar,
    input int chan[1024],
    input int hdr[11],
    output int perm[8],
    output int q[1024],
    output int rdiag[8],
    output int rraw[128],
    output int rec[88]
  );
  import "DPI-C" function void spt_qrd_ref_rayleigh(
    input  int  seed,
    input  int  n,
    input  real amp,
    output int  chan[1024]
  );
  import "DPI-C" function int spt_qrd_ref_sigma(input int nvar);
  import "DPI-C" function void spt_model_job(
    input int elems,
    input int group,
    input int layers,
    input int qam_word,
    input int nvar,
    input int list,
    input int sparse,
    input int budget,
    input int clip,
    input int threshold,
    input int budget_cap,
    output int fault,
    output int budget_eff,
    output int sigma,
    output int inv_mant,
    output int inv_shift,
    output longint clip_radius,
    output longint thr_radius
  );
  import "DPI-C" function void spt_model_qrd_group(
    input int layers,
    input int qam_word,
    input int nvar,
    input int tag,
    input int list,
    input int sparse,
    input int budget,
    input int clip,
    input int threshold,
    input bit [31:0] chan[512],
    output int perm[8],
    output bit [31:0] q[512],
    output int r[128],
    output bit [31:0] slot[88],
    output int slot_beats
  );

  localparam int unsigned Rows = 64;
  localparam int unsigned SlotBeats = 11;
  localparam int unsigned FreeDelayMax = 400;

  class Group;
    int tenant;
    int tag;
    int index;
    int n;
    int qam;
    int nvar;
    int chan[1024];
    int hdr[11];
    int perm[8];
    int q[1024];
    int rdiag[8];
    int rraw[128];
    int rec[88];
    spt_job_t job;
    longint req_cycle;
    longint start_cycle;
    longint last_write;
  endclass

  logic clk;
  logic rst_n;
  spt_cfg_t cfg;
  longint cycle;
  int errors;
  int commits;

  logic [NumTenants-1:0] matrix_valid;
  spt_matrix_id_t [NumTenants-1:0] matrix_id;
  logic chan_rd_en;
  spt_tenant_t chan_rd_tenant;
  logic [5:0] chan_rd_addr;
  logic [ChanDataW-1:0] chan_rd_data;
  logic [NumTenants-1:0] matrix_pop;
  logic desc_req;
  spt_tenant_t desc_tenant;
  spt_tag_t desc_tag;
  logic desc_gnt;
  logic desc_valid;
  spt_job_t desc_job;
  logic q_wr_en;
  spt_tenant_t q_wr_tenant;
  logic [QBufW-1:0] q_wr_buf;
  logic [LayerW-1:0] q_wr_col;
  spt_cplx16_t [NumPorts-1:0] q_wr_data;
  logic q_commit;
  spt_tenant_t q_commit_tenant;
  spt_qbuf_meta_t q_commit_meta;
  logic [NumTenants-1:0] qbuf_free;
  logic slot_wr_en;
  spt_tenant_t slot_wr_tenant;
  logic [RSlotW-1:0] slot_wr_slot;
  logic [3:0] slot_wr_beat;
  logic [SlotDataW-1:0] slot_wr_data;
  logic slot_commit;
  spt_tenant_t slot_commit_tenant;
  spt_slot_meta_t slot_commit_meta;
  logic [NumTenants-1:0] slot_avail;
  logic [NumTenants-1:0][RSlotW-1:0] slot_next;
  logic [NumTenants-1:0] flush_done;

  spt_qrd dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cfg_i                       (cfg),
      .ing_qrd_matrix_valid_i      (matrix_valid),
      .ing_qrd_matrix_id_i         (matrix_id),
      .qrd_ing_chan_rd_en_o        (chan_rd_en),
      .qrd_ing_chan_rd_tenant_o    (chan_rd_tenant),
      .qrd_ing_chan_rd_addr_o      (chan_rd_addr),
      .ing_qrd_chan_rd_data_i      (chan_rd_data),
      .qrd_ing_matrix_pop_o        (matrix_pop),
      .qrd_desc_rd_req_o           (desc_req),
      .qrd_desc_rd_tenant_o        (desc_tenant),
      .qrd_desc_rd_tag_o           (desc_tag),
      .desc_qrd_rd_gnt_i           (desc_gnt),
      .desc_qrd_rd_valid_i         (desc_valid),
      .desc_qrd_rd_job_i           (desc_job),
      .qrd_rot_q_wr_en_o           (q_wr_en),
      .qrd_rot_q_wr_tenant_o       (q_wr_tenant),
      .qrd_rot_q_wr_buf_o          (q_wr_buf),
      .qrd_rot_q_wr_col_o          (q_wr_col),
      .qrd_rot_q_wr_data_o         (q_wr_data),
      .qrd_rot_q_commit_o          (q_commit),
      .qrd_rot_q_commit_tenant_o   (q_commit_tenant),
      .qrd_rot_q_commit_meta_o     (q_commit_meta),
      .rot_qrd_qbuf_free_i         (qbuf_free),
      .qrd_sto_slot_wr_en_o        (slot_wr_en),
      .qrd_sto_slot_wr_tenant_o    (slot_wr_tenant),
      .qrd_sto_slot_wr_slot_o      (slot_wr_slot),
      .qrd_sto_slot_wr_beat_o      (slot_wr_beat),
      .qrd_sto_slot_wr_data_o      (slot_wr_data),
      .qrd_sto_slot_commit_o       (slot_commit),
      .qrd_sto_slot_commit_tenant_o(slot_commit_tenant),
      .qrd_sto_slot_commit_meta_o  (slot_commit_meta),
      .sto_slot_avail_i            (slot_avail),
      .sto_slot_next_i             (slot_next),
      .qrd_csr_flush_done_o        (flush_done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus state
  Group ing_q[NumTenants][$];
  Group exp_q[NumTenants][$];
  Group job_map[int];
  int next_tag[NumTenants];
  int free_delay_max;
  int slot_delay_max;
  int desc_delay_max;

  // ingress model
  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      matrix_valid[t] = ing_q[t].size() > 0 && !cfg.tenant_flush[t];
      matrix_id[t]    = '0;
      if (ing_q[t].size() > 0) begin
        matrix_id[t].tag   = spt_tag_t'(ing_q[t][0].tag);
        matrix_id[t].group = GroupCountW'(ing_q[t][0].index);
      end
    end
  end

  always @(posedge clk) begin
    if (chan_rd_en) begin
      chan_rd_data <= 'x;
      if (ing_q[chan_rd_tenant].size() > 0) begin
        Group g;
        int   col;
        int   beat;
        g    = ing_q[chan_rd_tenant][0];
        col  = int'(chan_rd_addr[5:3]);
        beat = int'(chan_rd_addr[2:0]);
        for (int row = 0; row < 8; row++) begin
          chan_rd_data[32*row+:16]    <= 16'(g.chan[(col*Rows+8*beat+row)*2]);
          chan_rd_data[32*row+16+:16] <= 16'(g.chan[(col*Rows+8*beat+row)*2+1]);
        end
        if (col >= g.n) begin
          $display("ERROR cycle %0d: channel read of column %0d beyond n=%0d", cycle, col, g.n);
          errors++;
        end
      end else begin
        $display("ERROR cycle %0d: channel read of tenant %0d without a matrix", cycle,
                 chan_rd_tenant);
        errors++;
      end
    end
    for (int t = 0; t < NumTenants; t++) begin
      if (matrix_pop[t]) begin
        if (ing_q[t].size() == 0) begin
          $display("ERROR cycle %0d: pop of tenant %0d without a matrix", cycle, t);
          errors++;
        end else begin
          current = ing_q[t].pop_front();
          current.start_cycle = cycle;
          current.last_write = 0;
          if (t == 2) flush_quiet = 1'b0;
        end
      end
    end
  end

  // descriptor read port model
  int desc_wait;
  logic [1:0] desc_pipe_valid;
  spt_job_t desc_pipe_job[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait       <= 0;
      desc_pipe_valid <= '0;
    end else begin
      desc_pipe_valid  <= {desc_pipe_valid[0], desc_gnt};
      desc_pipe_job[1] <= desc_pipe_job[0];
      if (desc_gnt) begin
        int key;
        key = int'(desc_tenant) * 256 + int'(desc_tag);
        if (!job_map.exists(key)) begin
          $display("ERROR cycle %0d: job read of unknown tenant %0d tag %0d", cycle, desc_tenant,
                   desc_tag);
          errors++;
          desc_pipe_job[0] <= 'x;
        end else begin
          desc_pipe_job[0] <= job_map[key].job;
        end
        desc_wait <= $urandom_range(desc_delay_max, 0);
      end else if (desc_req && desc_wait > 0) begin
        desc_wait <= desc_wait - 1;
      end
    end
  end

  assign desc_gnt   = desc_req && desc_wait == 0 && rst_n;
  assign desc_valid = desc_pipe_valid[1];
  assign desc_job   = desc_pipe_job[1];

  // rotation model: q buffers in ring order, freed after a random delay
  logic [NumPorts*32-1:0] qmem[NumTenants][QBuffers][MaxLayers];
  int qbuf_wptr[NumTenants];
  int qbuf_used[NumTenants];
  longint qfree_time[NumTenants][$];

  // store model: eight slots in ring order
  logic [SlotDataW-1:0] smem[NumTenants][RSlots][SlotBeats];
  int slot_wptr[NumTenants];
  int slot_used[NumTenants];
  longint sfree_time[NumTenants][$];

  always_comb begin
    for (int t = 0; t < NumTenants; t++) begin
      slot_avail[t] = slot_used[t] < RSlots;
      slot_next[t]  = RSlotW'(slot_wptr[t]);
    end
  end

  always @(posedge clk) begin
    qbuf_free <= '0;
    for (int t = 0; t < NumTenants; t++) begin
      if (qfree_time[t].size() > 0 && qfree_time[t][0] <= cycle && !cfg.tenant_flush[t]) begin
        void'(qfree_time[t].pop_front());
        qbuf_free[t] <= 1'b1;
        qbuf_used[t]--;
      end
      if (sfree_time[t].size() > 0 && sfree_time[t][0] <= cycle && !cfg.tenant_flush[t]) begin
        void'(sfree_time[t].pop_front());
        slot_used[t]--;
      end
    end
  end

  // write capture
  Group current;
  bit   flush_quiet;

  always @(posedge clk) begin
    if (q_wr_en) begin
      qmem[q_wr_tenant][q_wr_buf][q_wr_col] <= q_wr_data;
      if (current != null) current.last_write = cycle;
      if (cfg.tenant_flush[q_wr_tenant] || (flush_quiet && q_wr_tenant == 2'd2)) begin
        $display("ERROR cycle %0d: Q write for tenant %0d in flush", cycle, q_wr_tenant);
        errors++;
      end
    end
    if (slot_wr_en) begin
      smem[slot_wr_tenant][slot_wr_slot][slot_wr_beat] <= slot_wr_data;
      if (current != null) current.last_write = cycle;
      if (cfg.tenant_flush[slot_wr_tenant] || (flush_quiet && slot_wr_tenant == 2'd2)) begin
        $display("ERROR cycle %0d: slot write for tenant %0d in flush", cycle, slot_wr_tenant);
        errors++;
      end
    end
  end

  // events the traffic must reach
  int drops;
  int discards;
  int overlap_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.drop) drops++;
      if (dut.comp_discard_q && !$past(dut.comp_discard_q)) discards++;
      if (dut.load_busy && dut.comp_active_q) overlap_cycles++;
    end
  end

  // front-end share: compute cycles from a matrix pop to its commit, per tenant
  localparam int unsigned ShareSmall = 0;
  localparam int unsigned ShareLarge = 1;
  localparam longint ShareWarmup = 8000;
  localparam longint ShareWindow = 100000;

  int share_work_tenant;
  bit share_on;
  longint share_cycles[NumTenants];
  longint share_groups[NumTenants];
  longint share_window_cycles;
  longint share_starved_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      if (share_on) begin
        share_window_cycles++;
        if (share_work_tenant >= 0) share_cycles[share_work_tenant]++;
        if (!matrix_valid[ShareSmall] || !matrix_valid[ShareLarge]) share_starved_cycles++;
      end
      if (q_commit) begin
        if (share_on) share_groups[q_commit_tenant]++;
        share_work_tenant = -1;
      end
      for (int t = 0; t < NumTenants; t++) if (matrix_pop[t]) share_work_tenant = t;
    end
  end

  // latency figures per layer count
  longint lat_start_max[9];
  longint lat_grant_max[9];
  int lat_count[9];

  // commit check
  function automatic int coded_bits(int n, int qam);
    int bits = 0;
    for (int l = 0; l < n; l++) bits += 2 * (((qam >> (2 * l)) & 3) + 1);
    return bits;
  endfunction

  task automatic check_commit();
    Group g;
    int   t;
    int   buffer;
    int   slot;
    int   beats;
    t = int'(q_commit_tenant);
    if (!slot_commit || slot_commit_tenant != q_commit_tenant) begin
      $display("ERROR cycle %0d: Q and slot commits differ", cycle);
      errors++;
    end
    if (exp_q[t].size() == 0) begin
      $display("ERROR cycle %0d: unexpected commit for tenant %0d", cycle, t);
      errors++;
      return;
    end
    g = exp_q[t].pop_front();
    commits++;
    buffer = qbuf_wptr[t];
    slot   = slot_wptr[t];
    if (int'(q_commit_meta.tag) != g.tag || int'(q_commit_meta.group) != g.index ||
          int'(q_commit_meta.layers) != g.n || int'(q_commit_meta.slot) != slot) begin
      $display(
          "ERROR cycle %0d: tenant %0d Q meta tag %0d group %0d layers %0d slot %0d, expected %0d %0d %0d %0d",
          cycle, t, q_commit_meta.tag, q_commit_meta.group, q_commit_meta.layers,
          q_commit_meta.slot, g.tag, g.index, g.n, slot);
      errors++;
    end
    if (int'(slot_commit_meta.tag) != g.tag || int'(slot_commit_meta.layers) != g.n ||
          slot_commit_meta.budget != g.job.budget_eff ||
          int'(slot_commit_meta.bits) != coded_bits(
            g.n, g.qam
        )) begin
      $display("ERROR cycle %0d: tenant %0d slot meta mismatch", cycle, t);
      errors++;
    end
    if (qbuf_used[t] >= QBuffers) begin
      $display("ERROR cycle %0d: tenant %0d commits with all its Q buffers held", cycle, t);
      errors++;
    end
    if (slot_used[t] >= RSlots) begin
      $display("ERROR cycle %0d: tenant %0d commits into a full store", cycle, t);
      errors++;
    end
    for (int k = 0; k < g.n; k++) begin
      for (int i = 0; i < Rows; i++) begin
        logic [31:0] seen;
        logic [31:0] want;
        seen = qmem[t][buffer][k][32*i+:32];
        want = {16'(g.q[(k*Rows+i)*2+1]), 16'(g.q[(k*Rows+i)*2])};
        if (seen !== want) begin
          $display(
              "ERROR tenant %0d tag %0d group %0d n %0d: Q[%0d] row %0d seen %08h expected %08h",
              t, g.tag, g.index, g.n, k, i, seen, want);
          errors++;
          break;
        end
      end
    end
    beats = 1 + (g.n + 1) / 2 + (g.n * (g.n - 1) / 2 + 4) / 5;
    for (int b = 0; b < beats; b++) begin
      logic [SlotDataW-1:0] want;
      for (int w = 0; w < 8; w++) want[32*w+:32] = 32'(g.rec[b*8+w]);
      if (smem[t][slot][b] !== want) begin
        $display(
            "ERROR tenant %0d tag %0d group %0d n %0d: slot beat %0d seen %064h expected %064h", t,
            g.tag, g.index, g.n, b, smem[t][slot][b], want);
        errors++;
      end
    end
    if (g.last_write > 0) begin
      longint from_start;
      longint from_grant;
      from_start = g.last_write - g.start_cycle + 1;
      from_grant = g.last_write - g.req_cycle + 1;
      if (from_start > lat_start_max[g.n]) lat_start_max[g.n] = from_start;
      if (from_grant > lat_grant_max[g.n]) lat_grant_max[g.n] = from_grant;
      lat_count[g.n]++;
    end
    qbuf_wptr[t] = (qbuf_wptr[t] + 1) % QBuffers;
    qbuf_used[t]++;
    qfree_time[t].push_back(cycle + longint'($urandom_range(free_delay_max, 1)));
    slot_wptr[t] = (slot_wptr[t] + 1) % RSlots;
    slot_used[t]++;
    sfree_time[t].push_back(cycle + longint'($urandom_range(slot_delay_max, 1)));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (q_commit) check_commit();
      else if (slot_commit) begin
        $display("ERROR cycle %0d: slot commit without Q commit", cycle);
        errors++;
      end
      if (desc_req && desc_gnt) begin
        int key;
        key = int'(desc_tenant) * 256 + int'(desc_tag);
        if (job_map.exists(key)) begin
          foreach (exp_q[desc_tenant][i]) begin
            if (exp_q[desc_tenant][i].start_cycle == 0 &&
                  exp_q[desc_tenant][i].req_cycle == 0) begin
              exp_q[desc_tenant][i].req_cycle = cycle;
              break;
            end
          end
        end
      end
    end
  end

  // the project model and the local reference must agree on every group
  int ref_disagree;

  task automatic compare_model(Group g);
    bit [31:0] chan_words[512];
    int perm[8];
    bit [31:0] q[512];
    int r[128];
    bit [31:0] slot[88];
    int slot_beats;
    int beats;
    int bad;
    for (int j = 0; j < MaxLayers; j++) begin
      for (int i = 0; i < Rows; i++) begin
        chan_words[Rows*j+i] = {16'(g.chan[(j*Rows+i)*2+1]), 16'(g.chan[(j*Rows+i)*2])};
      end
    end
    spt_model_qrd_group(g.n, g.qam, g.nvar, g.tag, int'(g.job.desc.list), int'(g.job.desc.sparse),
                        int'(g.job.desc.budget), int'(g.job.clip), int'(g.job.threshold),
                        chan_words, perm, q, r, slot, slot_beats);
    beats = 1 + (g.n + 1) / 2 + (g.n * (g.n - 1) / 2 + 4) / 5;
    bad   = 0;
    if (slot_beats != beats) bad++;
    for (int k = 0; k < g.n; k++) begin
      if (perm[k] != g.perm[k]) bad++;
      for (int i = 0; i < Rows; i++) begin
        if (q[Rows*k+i] != {16'(g.q[(k*Rows+i)*2+1]), 16'(g.q[(k*Rows+i)*2])}) bad++;
      end
    end
    for (int w = 0; w < 8 * beats; w++) begin
      if (slot[w] != 32'(g.rec[w])) begin
        if (bad < 4) begin
          $display("  model slot beat %0d word %0d %08h, reference %08h", w / 8, w % 8, slot[w],
                   32'(g.rec[w]));
        end
        bad++;
      end
    end
    if (bad != 0) begin
      $display(
          "ERROR model and reference disagree on tenant %0d tag %0d group %0d (n %0d qam %04h nvar %0d): %0d words",
          g.tenant, g.tag, g.index, g.n, g.qam, g.nvar, bad);
      ref_disagree++;
    end
  endtask

  // stimulus
  task automatic add_group(int t, int tag, int index, int n, int qam, int nvar, spt_job_t job,
                           ref int chan[1024]);
    Group g;
    int hdr[11];
    int perm[8];
    int q[1024];
    int rdiag[8];
    int rraw[128];
    int rec[88];
    g = new();
    g.tenant = t;
    g.tag = tag;
    g.index = index;
    g.n = n;
    g.qam = qam;
    g.nvar = nvar;
    g.chan = chan;
    g.job = job;
    if (int'(job.sigma) != spt_qrd_ref_sigma(nvar)) begin
      $display("ERROR sigma of nvar %0d: model %0d, reference %0d", nvar, job.sigma,
               spt_qrd_ref_sigma(nvar));
      ref_disagree++;
    end
    hdr[0]  = tag;
    hdr[1]  = int'(g.job.desc.list);
    hdr[2]  = int'(g.job.desc.sparse);
    hdr[3]  = int'(g.job.budget_eff);
    hdr[4]  = int'(g.job.clip);
    hdr[5]  = int'(g.job.clip_radius[31:0]);
    hdr[6]  = int'(g.job.clip_radius[35:32]);
    hdr[7]  = int'(g.job.thr_radius[31:0]);
    hdr[8]  = int'(g.job.thr_radius[35:32]);
    hdr[9]  = int'(g.job.inv_mant);
    hdr[10] = int'(g.job.inv_shift);
    g.hdr   = hdr;
    spt_qrd_ref_group(n, qam, nvar, chan, hdr, perm, q, rdiag, rraw, rec);
    g.perm = perm;
    g.q = q;
    g.rdiag = rdiag;
    g.rraw = rraw;
    g.rec = rec;
    compare_model(g);
    job_map[t*256+tag] = g;
    ing_q[t].push_back(g);
    exp_q[t].push_back(g);
  endtask

  function automatic int random_qam(int n);
    int qam = 0;
    for (int l = 0; l < n; l++) qam |= $urandom_range(3, 0) << (2 * l);
    return qam;
  endfunction

  task automatic add_job(int t, int groups, int n, int qam, int nvar, int kind, real amp);
    int tag;
    int chan[1024];
    spt_job_t job;
    job = '0;
    job.desc.layers = LayerCountW'(n);
    job.desc.qam = 16'(qam);
    job.desc.nvar = NvarW'(nvar);
    job.desc.list = ListCountW'($urandom_range(16, 1));
    job.desc.sparse = SparseW'($urandom_range(16, 0));
    job.desc.budget = BudgetW'($urandom_range(1048575, 16));
    job.desc.elems = 16'($urandom_range(65535, 1));
    job.desc.group = 16'(min_group(4'(n)));
    job.clip = ClipW'($urandom_range(127, 1));
    job.threshold = ClipW'($urandom);
    begin
      int fault;
      int budget_eff;
      int sigma;
      int inv_mant;
      int inv_shift;
      longint clip_radius;
      longint thr_radius;
      spt_model_job(int'(job.desc.elems), int'(job.desc.group), n, qam, nvar, int'(job.desc.list),
                    int'(job.desc.sparse), int'(job.desc.budget), int'(job.clip),
                    int'(job.threshold), 1048575, fault, budget_eff, sigma, inv_mant, inv_shift,
                    clip_radius, thr_radius);
      if (fault != 0) begin
        $display("ERROR model faults the job (code %0d)", fault);
        errors++;
      end
      job.budget_eff = BudgetW'(budget_eff);
      job.sigma = SigmaW'(sigma);
      job.inv_mant = InvMantW'(inv_mant);
      job.inv_shift = InvShiftW'(inv_shift);
      job.clip_radius = MetricW'(clip_radius);
      job.thr_radius = MetricW'(thr_radius);
    end
    tag = next_tag[t];
    next_tag[t] = (next_tag[t] + 1) % 256;
    for (int index = 0; index < groups; index++) begin
      spt_qrd_ref_rayleigh(int'($urandom), n, amp, chan);
      unique case (kind)
        1: begin
          for (int i = 0; i < 2 * Rows; i++) chan[Rows*2+i] = chan[i];
          if (n > 3) for (int i = 0; i < 2 * Rows; i++) chan[3*Rows*2+i] = chan[2*Rows*2+i];
        end
        2: begin
          for (int i = 0; i < 2 * Rows; i++) chan[(n/2)*Rows*2+i] = 0;
        end
        3: begin
          for (int i = 0; i < 2 * Rows * n; i++) chan[i] = int'($urandom_range(65535, 0)) - 32768;
        end
        4: begin
          for (int i = 0; i < 2 * Rows; i++) chan[i] = 0;
          chan[0] = 32767;
          chan[1] = -32768;
        end
        5: begin
          for (int i = 0; i < 2 * Rows * n; i++) chan[i] = (i % 3 == 0) ? 32767 : -32768;
        end
        default: ;
      endcase
      add_group(t, tag, index, n, qam, nvar, job, chan);
    end
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while (cycle - start < limit) begin
      int pending = 0;
      for (int t = 0; t < NumTenants; t++) pending += exp_q[t].size();
      if (pending == 0) break;
      @(posedge clk);
    end
  endtask

  task automatic report_pending(string phase);
    for (int t = 0; t < NumTenants; t++) begin
      if (exp_q[t].size() != 0) begin
        $display("ERROR %s: tenant %0d still has %0d groups uncommitted", phase, t,
                 exp_q[t].size());
        errors++;
      end
    end
  endtask

  function automatic int nvar_for_snr(int snr_db);
    real v;
    v = 4194304.0 * (10.0 ** (-real'(snr_db) / 10.0));
    if (v < 1.0) v = 1.0;
    return int'(v);
  endfunction

  // two tenants backlogged at 4 and 8 layers with free downstream, each held to its weighted
  // share of the compute cycles
  task automatic share_phase(int weight_small, int weight_large);
    longint start;
    real share_expected[2];
    real share_seen[2];
    int tenants[2];
    tenants = '{ShareSmall, ShareLarge};
    free_delay_max = 1;
    slot_delay_max = 1;
    desc_delay_max = 0;
    cfg.weight[ShareSmall] = 4'(weight_small);
    cfg.weight[ShareLarge] = 4'(weight_large);
    share_expected[0] = real'(weight_small) / real'(weight_small + weight_large);
    share_expected[1] = real'(weight_large) / real'(weight_small + weight_large);

    start = cycle;
    while (cycle - start < ShareWarmup + ShareWindow) begin
      if (cycle - start == ShareWarmup) begin
        for (int t = 0; t < NumTenants; t++) begin
          share_cycles[t] = 0;
          share_groups[t] = 0;
        end
        share_window_cycles = 0;
        share_starved_cycles = 0;
        share_on = 1'b1;
      end
      if (ing_q[ShareSmall].size() < 3) begin
        add_job(ShareSmall, 4, 4, random_qam(4), nvar_for_snr(20), 0, 1.0);
      end
      if (ing_q[ShareLarge].size() < 3) begin
        add_job(ShareLarge, 2, 8, random_qam(8), nvar_for_snr(20), 0, 1.0);
      end
      @(posedge clk);
    end
    share_on = 1'b0;
    wait_idle(20000);
    report_pending("share");

    for (int i = 0; i < 2; i++) begin
      share_seen[i] = real'(share_cycles[tenants[i]]) /
            real'(share_cycles[ShareSmall] + share_cycles[ShareLarge]);
    end
    $display(
        "share at weights %0d:%0d over %0d cycles: n=4 %0d groups %0d cycles %.4f (expected %.4f), n=8 %0d groups %0d cycles %.4f (expected %.4f), unit busy %.4f",
        weight_small, weight_large, share_window_cycles, share_groups[ShareSmall],
        share_cycles[ShareSmall], share_seen[0], share_expected[0], share_groups[ShareLarge],
        share_cycles[ShareLarge], share_seen[1], share_expected[1],
        real'(share_cycles[ShareSmall] + share_cycles[ShareLarge]) / real'(share_window_cycles));
    if (share_starved_cycles != 0) begin
      $display("ERROR share: a tenant had no matrix pending in %0d cycles", share_starved_cycles);
      errors++;
    end
    for (int i = 0; i < 2; i++) begin
      if (share_seen[i] < 0.95 * share_expected[i] || share_seen[i] > 1.05 * share_expected[i]) begin
        $display(
            "ERROR share: tenant %0d gets %.4f of the compute cycles, expected %.4f within 5 %%",
            tenants[i], share_seen[i], share_expected[i]);
        errors++;
      end
    end
    cfg.weight[ShareSmall] = 4'd1;
    cfg.weight[ShareLarge] = 4'd1;
  endtask

  // flush of tenant 2, its expected work forgotten
  task automatic flush_tenant_two();
    longint start;
    #1;
    cfg.tenant_flush[2] = 1'b1;
    flush_quiet = 1'b1;
    @(posedge clk);
    #1;
    ing_q[2].delete();
    exp_q[2].delete();
    qfree_time[2].delete();
    sfree_time[2].delete();
    qbuf_wptr[2] = 0;
    qbuf_used[2] = 0;
    slot_wptr[2] = 0;
    slot_used[2] = 0;
    start = cycle;
    @(posedge clk);
    while (!flush_done[2] && cycle - start < 2048) @(posedge clk);
    if (!flush_done[2]) begin
      $display("ERROR flush of tenant 2 not done after 2048 cycles");
      errors++;
    end
    $display("flush of tenant 2 done after %0d cycles", cycle - start);
    repeat (3) @(posedge clk);
    cfg.tenant_flush[2] = 1'b0;
    @(posedge clk);
  endtask

  task automatic finish_run();
    $display("model and local reference: %0d groups disagree", ref_disagree);
    errors += ref_disagree;
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    errors = 0;
    commits = 0;
    cycle = 0;
    current = null;
    flush_quiet = 1'b0;
    ref_disagree = 0;
    drops = 0;
    discards = 0;
    overlap_cycles = 0;
    share_work_tenant = -1;
    share_on = 1'b0;
    free_delay_max = 4;
    slot_delay_max = 8;
    desc_delay_max = 0;
    for (int t = 0; t < NumTenants; t++) begin
      next_tag[t]  = 0;
      qbuf_wptr[t] = 0;
      qbuf_used[t] = 0;
      slot_wptr[t] = 0;
      slot_used[t] = 0;
    end
    for (int n = 0; n <= 8; n++) begin
      lat_start_max[n] = 0;
      lat_grant_max[n] = 0;
      lat_count[n] = 0;
    end
    cfg = '0;
    cfg.tenant_en = '1;
    cfg.quantum = 16'd1024;
    for (int t = 0; t < NumTenants; t++) cfg.weight[t] = 4'd1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // front-end share by compute cycles, run on its own
    if ($test$plusargs("share")) begin
      share_phase(1, 1);
      share_phase(1, 3);
      finish_run();
      // the process runs on past $finish until it waits
      @(posedge clk);
    end

    // isolated groups, n = 1 to 8, every qam order
    for (int n = 1; n <= 8; n++) begin
      automatic int qam = 0;
      for (int l = 0; l < n; l++) qam |= ((l + n) % 4) << (2 * l);
      add_job(0, 1, n, qam, nvar_for_snr(20), 0, 1.0);
      wait_idle(5000);
    end
    for (int qam = 0; qam < 4; qam++) begin
      add_job(1, 1, 4, qam * 16'h5555, nvar_for_snr(10), 0, 1.0);
      wait_idle(5000);
    end
    report_pending("isolated");
    $display("latency from group start to the last write (compute), and from the job request:");
    for (int n = 1; n <= 8; n++) begin
      $display("  n=%0d  start %0d cycles  request %0d cycles", n, lat_start_max[n],
               lat_grant_max[n]);
    end

    // directed corner cases
    add_job(0, 1, 2, 16'h0005, 1, 1, 1.0);
    add_job(0, 1, 4, 16'h00e4, nvar_for_snr(30), 1, 1.0);
    add_job(1, 1, 8, 16'h1b1b, nvar_for_snr(5), 1, 1.0);
    add_job(1, 1, 4, 16'h00ff, nvar_for_snr(20), 2, 1.0);
    add_job(2, 1, 1, 16'h0003, nvar_for_snr(20), 2, 1.0);
    add_job(2, 1, 8, 16'hffff, 1, 2, 1.0);
    add_job(3, 2, 6, random_qam(6), 1, 3, 1.0);
    add_job(3, 1, 3, random_qam(3), (1 << 28) - 1, 3, 1.0);
    add_job(0, 1, 4, random_qam(4), 1, 4, 1.0);
    add_job(0, 1, 5, random_qam(5), 3, 5, 1.0);
    add_job(1, 1, 7, random_qam(7), (1 << 28) - 1, 5, 1.0);
    add_job(2, 1, 2, random_qam(2), 1000, 0, 0.001);
    wait_idle(20000);
    report_pending("corner");

    // random multi-tenant traffic with slow downstream release
    free_delay_max = 1500;
    slot_delay_max = 3000;
    desc_delay_max = 3;
    for (int job = 0; job < 48; job++) begin
      int n;
      n = $urandom_range(8, 1);
      add_job($urandom_range(3, 0), $urandom_range(3, 1), n, random_qam(n), nvar_for_snr(
              $urandom_range(30, 0)), ($urandom_range(9, 0) == 0) ? 1 : 0, real'($urandom_range(
              200, 5)) / 100.0);
    end
    wait_idle(400000);
    report_pending("random");

    // one tenant against a slow store: a loaded group finds no slot and is dropped
    free_delay_max = 4;
    slot_delay_max = 3000;
    add_job(1, 12, 2, random_qam(2), nvar_for_snr(20), 0, 1.0);
    wait_idle(100000);
    report_pending("slow store");

    // tenant 2 flushed while its group is factored, the others keep running
    free_delay_max = 10;
    slot_delay_max = 20;
    for (int t = 0; t < NumTenants; t++) add_job(t, 3, 8, random_qam(8), nvar_for_snr(15), 0, 1.0);
    begin
      longint start;
      start = cycle;
      while (!(dut.comp_active_q && dut.comp_tenant_q == 2'd2) && cycle - start < 20000)
      @(posedge clk);
      repeat (40) @(posedge clk);
      flush_tenant_two();
      add_job(2, 2, 4, random_qam(4), nvar_for_snr(20), 0, 1.0);
    end
    wait_idle(50000);
    report_pending("flush");

    // tenant 2 flushed while its channel columns are read, then a group of tenant 0 is loaded
    for (int t = 0; t < NumTenants; t++) add_job(t, 2, 8, random_qam(8), nvar_for_snr(15), 0, 1.0);
    begin
      longint start;
      start = cycle;
      while (!(dut.u_load.state_q == dut.u_load.StRead && dut.u_load.tenant_q == 2'd2 &&
               dut.u_load.rd_col_q == 3'd1 && dut.u_load.rd_beat_q == 3'd3) &&
             cycle - start < 20000)
      @(posedge clk);
      if (cycle - start >= 20000) begin
        $display("ERROR tenant 2 never read its second column");
        errors++;
      end
      flush_tenant_two();
      add_job(0, 2, 8, random_qam(8), nvar_for_snr(15), 0, 1.0);
    end
    wait_idle(50000);
    report_pending("flush mid-column");

    $display("%0d groups committed", commits);
    for (int n = 1; n <= 8; n++) begin
      $display(
          "  n=%0d  %0d groups  worst start-to-last-write %0d cycles  worst request-to-last-write %0d cycles",
          n, lat_count[n], lat_start_max[n], lat_grant_max[n]);
    end
    if (lat_start_max[4] > 200) begin
      $display("ERROR n=4 takes %0d cycles, more than 200", lat_start_max[4]);
      errors++;
    end
    if (lat_start_max[8] > 640) begin
      $display("ERROR n=8 takes %0d cycles, more than 640", lat_start_max[8]);
      errors++;
    end
    for (int n = 1; n <= 8; n++) begin
      if (lat_count[n] == 0) begin
        $display("ERROR no latency figure for n=%0d", n);
        errors++;
      end
    end
    $display(
        "%0d loaded groups dropped for want of a slot, %0d groups discarded by a flush, %0d cycles of load under compute",
        drops, discards, overlap_cycles);
    if (drops == 0 || discards == 0 || overlap_cycles == 0) begin
      $display("ERROR the traffic missed a drop, a flush discard or a load overlap");
      errors++;
    end
    finish_run();
  end

  initial begin
    #50000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule

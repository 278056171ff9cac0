module tb_spt_rot;

  import spt_pkg::*;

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
  import "DPI-C" function void spt_model_rotate(
    input int layers,
    input bit [31:0] q[512],
    input bit [31:0] y[64],
    output int ybar[16]
  );

  localparam int Rows = 64;
  localparam int Credits = VecFifoDepth;
  localparam int FlushLimit = 2048;
  localparam int ShareWarmup = 400;
  localparam int ShareWindow = 6000;
  localparam real ShareTolerance = 0.05;

  // q sources
  localparam int QModel = 0;
  localparam int QRandom = 1;
  localparam int QExtreme = 2;

  // received vector mixes
  localparam int YModerate = 0;
  localparam int YMixed = 1;
  localparam int YExtreme = 2;

  // store pop policies
  localparam int PopAlways = 0;
  localparam int PopRandom = 1;
  localparam int PopStall = 2;

  class Group;
    int tenant;
    int job;
    int tag;
    int index;
    int n;
    int slot;
    bit [31:0] q[512];
  endclass

  class Element;
    int tenant;
    int job;
    int tag;
    int index;
    int group;
    bit last_of_group;
    bit last_of_job;
    longint shown;
    bit [31:0] y[64];
    bit apri;
    logic [ApriW-1:0] block;
  endclass

  class Entry;
    bit is_release;
    int slot;
    bit last_use;
    int tag;
    int index;
    bit last_of_job;
    int n;
    int group;
    logic [MaxLayers-1:0][2*VecW-1:0] vec;
    logic [ApriW-1:0] block;
  endclass

  logic clk;
  logic rst_n;
  bit tb_run;
  spt_cfg_t cfg;
  longint cycle;
  int errors;

  logic q_wr_en;
  spt_tenant_t q_wr_tenant;
  logic [QBufW-1:0] q_wr_buf;
  logic [LayerW-1:0] q_wr_col;
  spt_cplx16_t [NumPorts-1:0] q_wr_data;
  logic q_commit;
  spt_tenant_t q_commit_tenant;
  spt_qbuf_meta_t q_commit_meta;
  logic [NumTenants-1:0] qbuf_free;

  logic [NumTenants-1:0] head_shown;
  logic [NumTenants-1:0] elem_valid;
  spt_ing_elem_t [NumTenants-1:0] elem;
  logic ant_rd_en;
  spt_tenant_t ant_rd_tenant;
  logic [1:0] ant_rd_beat;
  logic [AntDataW-1:0] ant_rd_data;
  logic [ApriW-1:0] apri_rd_data;
  logic [NumTenants-1:0] elem_pop;
  spt_tag_t [NumTenants-1:0] done_tag;

  logic vec_valid;
  spt_tenant_t vec_tenant;
  spt_vec_entry_t vec_entry;
  logic [ApriW-1:0] vec_apri;
  logic [NumTenants-1:0] vec_pop;
  logic [NumTenants-1:0] flush_done;

  spt_rot dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_i                    (cfg),
      .qrd_rot_q_wr_en_i        (q_wr_en),
      .qrd_rot_q_wr_tenant_i    (q_wr_tenant),
      .qrd_rot_q_wr_buf_i       (q_wr_buf),
      .qrd_rot_q_wr_col_i       (q_wr_col),
      .qrd_rot_q_wr_data_i      (q_wr_data),
      .qrd_rot_q_commit_i       (q_commit),
      .qrd_rot_q_commit_tenant_i(q_commit_tenant),
      .qrd_rot_q_commit_meta_i  (q_commit_meta),
      .rot_qrd_qbuf_free_o      (qbuf_free),
      .ing_rot_elem_valid_i     (elem_valid),
      .ing_rot_elem_i           (elem),
      .rot_ing_ant_rd_en_o      (ant_rd_en),
      .rot_ing_ant_rd_tenant_o  (ant_rd_tenant),
      .rot_ing_ant_rd_beat_o    (ant_rd_beat),
      .ing_rot_ant_rd_data_i    (ant_rd_data),
      .ing_rot_apri_rd_data_i   (apri_rd_data),
      .rot_ing_elem_pop_o       (elem_pop),
      .ing_rot_done_tag_i       (done_tag),
      .rot_sto_vec_valid_o      (vec_valid),
      .rot_sto_vec_tenant_o     (vec_tenant),
      .rot_sto_vec_entry_o      (vec_entry),
      .rot_sto_vec_apri_o       (vec_apri),
      .sto_vec_pop_i            (vec_pop),
      .rot_csr_flush_done_o     (flush_done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  assign elem_valid = head_shown & ~cfg.tenant_flush;

  // testbench state
  Group q_todo[NumTenants][$];
  Group q_held[NumTenants][$];
  Element ing_q[NumTenants][$];
  Entry exp_q[NumTenants][$];
  int next_tag[NumTenants];
  int job_serial;
  int slot_next[NumTenants];
  int qbuf_wptr[NumTenants];
  int qbuf_used[NumTenants];
  int qbuf_used_max[NumTenants];
  bit flush_release[NumTenants];
  bit flush_prev[NumTenants];
  bit done_seen[NumTenants];
  int outstanding[NumTenants];
  int outstanding_max[NumTenants];
  int store_held[NumTenants];
  int pop_mode[NumTenants];
  int pop_percent;
  int elem_gap_max;
  int long_gap_percent;
  int long_gap_max;
  int q_gap_percent;
  int q_wait_max;

  // q writer
  Group writing;
  int write_col;
  int write_wait;
  int write_last;

  // event counts
  int vectors[NumTenants];
  int apri_vectors;
  int releases;
  int saturated_lanes;
  int unused_lane_nonzero;
  int flushed_writes;
  int model_disagree;
  int first_cycle_writes;
  bit reset_first_cycle;
  longint start_cycle[NumTenants];
  int stale_garbage_cycles;
  int early_frees;
  bit stall_bursts;
  bit tag_wrapped;

  // rate and share measurement
  bit measure_on;
  int measure_tenant;
  int measure_skip;
  int measure_count;
  longint measure_first;
  longint measure_last;
  longint measure_prev;
  longint measure_min;
  longint measure_max;
  bit share_on;
  bit run_on;
  int run_tenant;
  int run_length;
  int run_max;
  longint share_cycles[NumTenants];

  function automatic int max_cycles(int n);
    return n > 4 ? n : 4;
  endfunction

  function automatic logic [15:0] clamp16(longint value);
    if (value > 32767) return 16'sd32767;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  function automatic longint gauss(real sigma);
    real sum = 0.0;
    for (int i = 0; i < 4; i++) sum += real'($urandom_range(20000, 0)) / 10000.0 - 1.0;
    return longint'(sum * sigma / 1.1547);
  endfunction

  function automatic int nvar_for_snr(int snr_db);
    real v;
    v = 4194304.0 * (10.0 ** (-real'(snr_db) / 10.0));
    if (v < 1.0) v = 1.0;
    return int'(v);
  endfunction

  function automatic logic [2*VecW-1:0] pack_lane(int re, int im);
    return {VecW'(im), VecW'(re)};
  endfunction

  // a-priori block of an element of a flagged job, a hash of its tenant, tag and index
  function automatic logic [ApriW-1:0] apri_block(int t, int tag, int index);
    logic [ApriW-1:0] block;
    logic [31:0] state;
    state = 32'(t * 7919 + tag * 104729 + index * 1299709 + 1);
    for (int w = 0; w < ApriW / 32; w++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      block[32*w+:32] = state;
    end
    return block;
  endfunction

  // independent rotation of one lane from the interface formula. The loop-heavy functions are kept
  // out of line because Verilator otherwise copies them into every call site of the stimulus tasks
  // and the build takes several times longer.
  function automatic logic [2*VecW-1:0] reference_lane(Group g, Element e, int k);
    // verilator no_inline_task
    longint sum_re = 0;
    longint sum_im = 0;
    longint part[2];
    for (int i = 0; i < Rows; i++) begin
      longint q_re = longint'($signed(g.q[Rows*k+i][15:0]));
      longint q_im = longint'($signed(g.q[Rows*k+i][31:16]));
      longint y_re = longint'($signed(e.y[i][15:0]));
      longint y_im = longint'($signed(e.y[i][31:16]));
      sum_re += q_re * y_re + q_im * y_im;
      sum_im += q_re * y_im - q_im * y_re;
    end
    part[0] = (sum_re + 1024) >>> 11;
    part[1] = (sum_im + 1024) >>> 11;
    for (int p = 0; p < 2; p++) begin
      if (part[p] > 8388607) part[p] = 8388607;
      if (part[p] < -8388608) part[p] = -8388608;
    end
    return pack_lane(int'(part[0]), int'(part[1]));
  endfunction

  // stimulus
  function automatic Group make_group(int t, int tag, int index, int n, int source, int nvar);
    Group g;
    bit [31:0] chan[512];
    bit [31:0] q[512];
    int perm[8];
    int r[128];
    bit [31:0] slot_words[88];
    int slot_beats;
    g            = new();
    g.tenant     = t;
    g.tag        = tag;
    g.index      = index;
    g.n          = n;
    g.slot       = slot_next[t];
    slot_next[t] = (slot_next[t] + 1) % RSlots;
    for (int w = 0; w < 512; w++) begin
      chan[w] = '0;
      q[w]    = '0;
    end
    unique case (source)
      QModel: begin
        for (int w = 0; w < Rows * n; w++) begin
          chan[w] = {clamp16(gauss(1448.0)), clamp16(gauss(1448.0))};
        end
        spt_model_qrd_group(n, 0, nvar, tag, 1, 0, 1024, 64, 8, chan, perm, q, r, slot_words,
                            slot_beats);
      end
      QRandom: for (int w = 0; w < Rows * n; w++) q[w] = $urandom;
      default: for (int w = 0; w < Rows * n; w++) q[w] = 32'h8000_8000;
    endcase
    g.q = q;
    return g;
  endfunction

  function automatic Entry expect_vector(Group g, Element e);
    Entry x;
    bit [31:0] q[512];
    bit [31:0] y[64];
    int ybar[16];
    x = new();
    x.is_release = 1'b0;
    x.slot = g.slot;
    x.last_use = e.last_of_group;
    x.tag = e.tag;
    x.index = e.index;
    x.last_of_job = e.last_of_job;
    x.n = g.n;
    x.group = g.index;
    x.block = e.apri ? e.block : '0;
    q = g.q;
    y = e.y;
    spt_model_rotate(g.n, q, y, ybar);
    x.vec = '0;
    for (int k = 0; k < g.n; k++) begin
      logic [2*VecW-1:0] independent;
      x.vec[k] = pack_lane(ybar[2*k], ybar[2*k+1]);
      independent = reference_lane(g, e, k);
      if (independent !== x.vec[k]) begin
        $display(
            "ERROR model rotation of tenant %0d tag %0d element %0d lane %0d is %012h, formula gives %012h",
            e.tenant, e.tag, e.index, k, x.vec[k], independent);
        model_disagree++;
      end
      if (ybar[2*k] == 8388607 || ybar[2*k] == -8388608 || ybar[2*k+1] == 8388607 ||
          ybar[2*k+1] == -8388608)
        saturated_lanes++;
    end
    return x;
  endfunction

  function automatic void fill_y(Element e, int n, int mix);
    // verilator no_inline_task
    int kind;
    kind = 0;
    if (mix == YMixed) kind = $urandom_range(9, 0) < 7 ? 0 : $urandom_range(3, 1);
    if (mix == YExtreme) kind = 3;
    for (int i = 0; i < Rows; i++) begin
      unique case (kind)
        0:
        e.y[i] = {
          clamp16(gauss(1448.0 * $sqrt(real'(n)))), clamp16(gauss(1448.0 * $sqrt(real'(n))))
        };
        1: e.y[i] = $urandom;
        2: e.y[i] = '0;
        default: e.y[i] = 32'h8000_8000;
      endcase
    end
  endfunction

  function automatic longint element_gap();
    if ($urandom_range(99, 0) < long_gap_percent) return longint'($urandom_range(long_gap_max, 1));
    return longint'($urandom_range(elem_gap_max, 0));
  endfunction

  task automatic push_element(int t, Element e);
    if (ing_q[t].size() == 0) e.shown = cycle + element_gap();
    ing_q[t].push_back(e);
  endtask

  function automatic logic [AntDataW-1:0] random_beat();
    logic [AntDataW-1:0] data;
    for (int w = 0; w < AntDataW / 32; w++) data[32*w+:32] = $urandom;
    return data;
  endfunction

  function automatic logic [ApriW-1:0] random_apri();
    logic [ApriW-1:0] data;
    for (int w = 0; w < ApriW / 32; w++) data[32*w+:32] = $urandom;
    return data;
  endfunction

  // element fields while nothing is offered. Half of them sit just at or after the oldest held
  // group, so that a release or a match formed without the valid bit would fire.
  function automatic spt_ing_elem_t garbage_elem(int t);
    spt_ing_elem_t value;
    value = spt_ing_elem_t'($bits(spt_ing_elem_t)'({$urandom, $urandom}));
    if (q_held[t].size() > 0 && $urandom_range(1, 0) == 0) begin
      value.elem.tag = spt_tag_t'(q_held[t][0].tag + $urandom_range(1, 0));
      value.group = GroupCountW'(q_held[t][0].index + $urandom_range(2, 0));
    end
    return value;
  endfunction

  // the element fields name a newer job or a newer group of the same job than the buffer
  function automatic bit newer_than(spt_ing_elem_t value, Group g);
    logic [TagW-1:0] ahead;
    ahead = value.elem.tag - spt_tag_t'(g.tag);
    if (ahead == '0) return int'(value.group) > g.index;
    return !ahead[TagW-1];
  endfunction

  // index of an element of the group still at the ingress, or -1
  function automatic int waiting_index(int t, Group g, bit popping);
    for (int i = popping ? 1 : 0; i < ing_q[t].size(); i++) begin
      if (ing_q[t][i].job == g.job && ing_q[t][i].group == g.index) return ing_q[t][i].index;
    end
    return -1;
  endfunction

  // one job: elements below ant_cut of groups below chan_cut arrive, and a hole cuts one group short
  task automatic add_job(int t, int n, int elems, int group, int ant_cut, int chan_cut, int source,
                         int mix, int hole = -1, int hole_keep = 0);
    int tag;
    int groups;
    int nvar;
    tag = next_tag[t];
    next_tag[t] = (next_tag[t] + 1) % 256;
    job_serial++;
    if (tag == 0) tag_wrapped = 1'b1;
    groups = (elems + group - 1) / group;
    nvar   = nvar_for_snr($urandom_range(30, 0));
    for (int g = 0; g < groups && g < chan_cut; g++) begin
      Group grp;
      bit   complete;
      grp = make_group(t, tag, g, n, source, nvar);
      grp.job = job_serial;
      q_todo[t].push_back(grp);
      complete = 1'b0;
      for (int i = g * group; i < (g + 1) * group && i < elems && i < ant_cut; i++) begin
        Element e;
        if (g == hole && i - g * group >= hole_keep) break;
        e = new();
        e.tenant = t;
        e.job = job_serial;
        e.tag = tag;
        e.index = i;
        e.group = g;
        e.last_of_group = (i % group == group - 1) || i == elems - 1;
        e.last_of_job = i == elems - 1;
        e.apri = tag % 2 == 1;
        e.block = apri_block(t, tag, i);
        fill_y(e, n, mix);
        exp_q[t].push_back(expect_vector(grp, e));
        push_element(t, e);
        if (e.last_of_group) complete = 1'b1;
      end
      if (!complete) begin
        Entry x;
        x = new();
        x.is_release = 1'b1;
        x.slot = grp.slot;
        x.tag = tag;
        x.group = g;
        x.n = n;
        x.block = '0;
        exp_q[t].push_back(x);
      end
    end
  endtask

  // entry written to the store
  task automatic check_entry(int t);
    Entry x;
    if (exp_q[t].size() == 0) begin
      $display("ERROR cycle %0d: unexpected store entry for tenant %0d kind %0d tag %0d index %0d",
               cycle, t, vec_entry.kind, vec_entry.elem.tag, vec_entry.elem.index);
      errors++;
      return;
    end
    x = exp_q[t].pop_front();
    if (x.is_release) begin
      if (vec_entry.kind != VecKindRelease || int'(vec_entry.slot) != x.slot) begin
        $display(
            "ERROR cycle %0d: tenant %0d expected release of slot %0d (tag %0d group %0d), seen kind %0d slot %0d tag %0d index %0d",
            cycle, t, x.slot, x.tag, x.group, vec_entry.kind, vec_entry.slot, vec_entry.elem.tag,
            vec_entry.elem.index);
        errors++;
      end
      if (vec_apri !== '0) begin
        $display("ERROR cycle %0d: tenant %0d release of slot %0d carries an a-priori block",
                 cycle, t, x.slot);
        errors++;
      end
      releases++;
      if (share_on) share_cycles[t] += 1;
      return;
    end
    if (vec_entry.kind == VecKindRelease) begin
      $display(
          "ERROR cycle %0d: tenant %0d released slot %0d while its element tag %0d index %0d of slot %0d was due",
          cycle, t, vec_entry.slot, x.tag, x.index, x.slot);
      errors++;
      return;
    end
    if (vec_entry.kind != VecKindVector || int'(vec_entry.slot) != x.slot ||
        vec_entry.slot_last_use != x.last_use || int'(vec_entry.elem.tag) != x.tag ||
        int'(vec_entry.elem.index) != x.index || vec_entry.elem.last_of_job != x.last_of_job) begin
      $display(
          "ERROR cycle %0d: tenant %0d tag %0d index %0d: seen kind %0d slot %0d last_use %0d tag %0d index %0d last_of_job %0d, expected slot %0d last_use %0d last_of_job %0d",
          cycle, t, x.tag, x.index, vec_entry.kind, vec_entry.slot, vec_entry.slot_last_use,
          vec_entry.elem.tag, vec_entry.elem.index, vec_entry.elem.last_of_job, x.slot, x.last_use,
          x.last_of_job);
      errors++;
    end
    for (int k = 0; k < x.n; k++) begin
      if (vec_entry.vec[k] !== x.vec[k]) begin
        $display(
            "ERROR cycle %0d: tenant %0d tag %0d index %0d n %0d lane %0d seen %012h expected %012h",
            cycle, t, x.tag, x.index, x.n, k, vec_entry.vec[k], x.vec[k]);
        errors++;
      end
    end
    for (int k = x.n; k < MaxLayers; k++) begin
      if (vec_entry.vec[k] !== '0) unused_lane_nonzero++;
    end
    if (vec_apri !== x.block) begin
      $display("ERROR cycle %0d: tenant %0d tag %0d index %0d a-priori block %0h, expected %0h",
               cycle, t, x.tag, x.index, vec_apri, x.block);
      errors++;
    end
    if (x.block != '0) apri_vectors++;
    vectors[t]++;
    if (share_on) share_cycles[t] += longint'(max_cycles(x.n));
    if (run_on) begin
      run_length = t == run_tenant ? run_length + 1 : 0;
      if (run_length > run_max) run_max = run_length;
    end
    if (measure_on && t == measure_tenant) begin
      measure_count++;
      if (measure_count == measure_skip + 1) measure_first = cycle;
      if (measure_count > measure_skip + 1) begin
        longint gap;
        gap = cycle - measure_prev;
        if (gap < measure_min) measure_min = gap;
        if (gap > measure_max) measure_max = gap;
      end
      measure_prev = cycle;
      measure_last = cycle;
    end
  endtask

  function automatic logic [AntDataW-1:0] ant_beat(Element e, int beat);
    logic [AntDataW-1:0] data;
    for (int m = 0; m < PortsPerAntBeat; m++) data[32*m+:32] = e.y[PortsPerAntBeat*beat+m];
    return data;
  endfunction

  // ingress, q writer and store models
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!tb_run) begin
      q_wr_en <= 1'b0;
      q_commit <= 1'b0;
      head_shown <= '0;
      done_tag <= '0;
      vec_pop <= '0;
      ant_rd_data <= '0;
      apri_rd_data <= '0;
    end else begin
      ant_rd_data  <= random_beat();
      apri_rd_data <= random_apri();

      // flush-done rule
      for (int t = 0; t < NumTenants; t++) begin
        if (flush_done[t] && !flush_prev[t]) begin
          $display("ERROR cycle %0d: tenant %0d flush done without flush in the cycle before",
                   cycle, t);
          errors++;
        end
        if (cfg.tenant_flush[t]) begin
          if (flush_done[t]) done_seen[t] = 1'b1;
          else if (done_seen[t]) begin
            $display("ERROR cycle %0d: tenant %0d flush done fell while the flush holds", cycle, t);
            errors++;
          end
        end
        flush_prev[t] = cfg.tenant_flush[t];
      end

      // q buffer frees
      for (int t = 0; t < NumTenants; t++) begin
        if (!qbuf_free[t]) continue;
        if (cfg.tenant_flush[t]) begin
          if (done_seen[t]) begin
            $display("ERROR cycle %0d: tenant %0d Q buffer freed after flush done", cycle, t);
            errors++;
          end
        end else if (qbuf_used[t] == 0) begin
          $display("ERROR cycle %0d: tenant %0d frees a Q buffer it does not hold", cycle, t);
          errors++;
        end else begin
          int index;
          index = waiting_index(t, q_held[t][0], elem_pop[t] && ing_q[t].size() > 0);
          if (index >= 0) begin
            $display(
                "ERROR cycle %0d: tenant %0d freed the Q buffer of tag %0d group %0d while its element %0d waits at the ingress",
                cycle, t, q_held[t][0].tag, q_held[t][0].index, index);
            errors++;
            early_frees++;
          end
          qbuf_used[t]--;
          void'(q_held[t].pop_front());
        end
      end

      // antenna reads and pops
      if (ant_rd_en) begin
        int t;
        t = int'(ant_rd_tenant);
        if (cfg.tenant_flush[t]) begin
          if (done_seen[t]) begin
            $display("ERROR cycle %0d: tenant %0d antenna read after flush done", cycle, t);
            errors++;
          end
        end else if (!elem_valid[t] || ing_q[t].size() == 0) begin
          $display("ERROR cycle %0d: antenna read of tenant %0d without an element", cycle, t);
          errors++;
        end else begin
          ant_rd_data <= ant_beat(ing_q[t][0], int'(ant_rd_beat));
          if (ant_rd_beat == 2'd0) apri_rd_data <= ing_q[t][0].apri ? ing_q[t][0].block : '0;
          // a beat-0 read can be a look-ahead that no grant takes, so an element counts as
          // started with its beat-1 read
          if (ant_rd_beat == 2'd1) start_cycle[t] = cycle;
        end
      end
      for (int t = 0; t < NumTenants; t++) begin
        if (!elem_pop[t]) continue;
        if (cfg.tenant_flush[t]) begin
          if (done_seen[t]) begin
            $display("ERROR cycle %0d: tenant %0d element pop after flush done", cycle, t);
            errors++;
          end
        end else if (!elem_valid[t] || ing_q[t].size() == 0 || !ant_rd_en ||
                     int'(ant_rd_tenant) != t || ant_rd_beat != 2'd3) begin
          $display("ERROR cycle %0d: tenant %0d pop without its element or beat-3 read", cycle, t);
          errors++;
        end else begin
          void'(ing_q[t].pop_front());
          if (ing_q[t].size() > 0) begin
            ing_q[t][0].shown = cycle + element_gap();
          end
        end
      end

      // store pops, seen by the rotation one cycle after they are driven
      for (int t = 0; t < NumTenants; t++) begin
        bit pop;
        if (vec_pop[t] && !cfg.tenant_flush[t]) outstanding[t]--;
        pop = 1'b0;
        if (!cfg.tenant_flush[t] && store_held[t] > 0) begin
          unique case (pop_mode[t])
            PopAlways: pop = 1'b1;
            PopRandom: pop = $urandom_range(99, 0) < pop_percent;
            default:   pop = 1'b0;
          endcase
        end
        if (pop) store_held[t]--;
        vec_pop[t] <= pop;
      end

      // store writes
      if (vec_valid) begin
        int t;
        t = int'(vec_tenant);
        if (cfg.tenant_flush[t]) begin
          flushed_writes++;
          if (done_seen[t]) begin
            $display("ERROR cycle %0d: tenant %0d store write after flush done", cycle, t);
            errors++;
          end
        end else begin
          check_entry(t);
          outstanding[t]++;
          store_held[t]++;
          if (outstanding[t] > outstanding_max[t]) outstanding_max[t] = outstanding[t];
          if (outstanding[t] > Credits) begin
            $display("ERROR cycle %0d: tenant %0d has %0d store entries, beyond its %0d credits",
                     cycle, t, outstanding[t], Credits);
            errors++;
          end
        end
      end

      // q writer, one group at a time as the QR writes them
      q_wr_en  <= 1'b0;
      q_commit <= 1'b0;
      if (writing != null && cfg.tenant_flush[writing.tenant] && !flush_release[writing.tenant])
        writing = null;
      if (writing == null) begin
        if (write_wait > 0) write_wait--;
        else begin
          for (int i = 1; i <= NumTenants; i++) begin
            int t;
            t = (write_last + i) % NumTenants;
            if (q_todo[t].size() > 0 && qbuf_used[t] < QBuffers &&
                (!cfg.tenant_flush[t] || flush_release[t])) begin
              writing = q_todo[t].pop_front();
              write_col = 0;
              write_last = t;
              break;
            end
          end
        end
      end
      if (writing != null && !($urandom_range(99, 0) < q_gap_percent)) begin
        int t;
        t = writing.tenant;
        if (write_col < writing.n) begin
          q_wr_en     <= 1'b1;
          q_wr_tenant <= spt_tenant_t'(t);
          q_wr_buf    <= QBufW'(qbuf_wptr[t]);
          q_wr_col    <= LayerW'(write_col);
          for (int i = 0; i < Rows; i++) q_wr_data[i] <= writing.q[Rows*write_col+i];
          if (flush_release[t]) first_cycle_writes++;
          write_col++;
        end else begin
          q_commit             <= 1'b1;
          q_commit_tenant      <= spt_tenant_t'(t);
          q_commit_meta.tag    <= spt_tag_t'(writing.tag);
          q_commit_meta.group  <= GroupCountW'(writing.index);
          q_commit_meta.layers <= LayerCountW'(writing.n);
          q_commit_meta.slot   <= RSlotW'(writing.slot);
          qbuf_wptr[t] = (qbuf_wptr[t] + 1) % QBuffers;
          qbuf_used[t]++;
          if (qbuf_used[t] > qbuf_used_max[t]) qbuf_used_max[t] = qbuf_used[t];
          q_held[t].push_back(writing);
          writing    = null;
          write_wait = $urandom_range(q_wait_max, 0);
        end
      end

      // ingress heads for the next cycle
      for (int t = 0; t < NumTenants; t++) begin
        bit shown;
        shown = ing_q[t].size() > 0 && ing_q[t][0].shown <= cycle;
        head_shown[t] <= shown;
        done_tag[t]   <= spt_tag_t'(ing_q[t].size() > 0 ? ing_q[t][0].tag : next_tag[t]);
        if (shown) begin
          elem[t]                  <= '0;
          elem[t].elem.tag         <= spt_tag_t'(ing_q[t][0].tag);
          elem[t].elem.index       <= ElemCountW'(ing_q[t][0].index);
          elem[t].elem.last_of_job <= ing_q[t][0].last_of_job;
          elem[t].group            <= GroupCountW'(ing_q[t][0].group);
          elem[t].last_of_group    <= ing_q[t][0].last_of_group;
          elem[t].apri             <= ing_q[t][0].apri;
        end else begin
          spt_ing_elem_t garbage;
          bit held;
          garbage = garbage_elem(t);
          elem[t] <= garbage;
          held = !cfg.tenant_flush[t] && q_held[t].size() > 0;
          if (held && newer_than(garbage, q_held[t][0])) begin
            if (waiting_index(t, q_held[t][0], 1'b0) >= 0) stale_garbage_cycles++;
          end
        end
      end
    end
  end

  // waiting and reporting
  function automatic int pending_work();
    int pending = 0;
    for (int t = 0; t < NumTenants; t++) begin
      pending += exp_q[t].size() + ing_q[t].size() + q_todo[t].size();
    end
    if (writing != null) pending++;
    return pending;
  endfunction

  task automatic wait_idle(longint limit, string phase);
    longint start;
    start = cycle;
    while (pending_work() > 0 && cycle - start < limit) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("%s: idle at cycle %0d", phase, cycle);
    for (int t = 0; t < NumTenants; t++) begin
      if (exp_q[t].size() != 0) begin
        $display(
            "ERROR %s: tenant %0d still expects %0d store entries, next tag %0d index %0d release %0d",
            phase, t, exp_q[t].size(), exp_q[t][0].tag, exp_q[t][0].index, exp_q[t][0].is_release);
        errors++;
      end
      if (ing_q[t].size() != 0) begin
        $display("ERROR %s: tenant %0d still holds %0d elements at the ingress", phase, t,
                 ing_q[t].size());
        errors++;
      end
      if (q_todo[t].size() != 0) begin
        $display("ERROR %s: tenant %0d still has %0d Q buffers to write", phase, t,
                 q_todo[t].size());
        errors++;
      end
    end
  endtask

  task automatic add_random_job();
    int t;
    int n;
    int group;
    int elems;
    int groups;
    int ant_cut;
    int chan_cut;
    int source;
    t = $urandom_range(3, 0);
    n = $urandom_range(8, 1);
    group = int'(min_group(4'(n))) + $urandom_range(int'(min_group(4'(n))), 0);
    elems = $urandom_range(3 * group, 1);
    groups = (elems + group - 1) / group;
    ant_cut = $urandom_range(3, 0) == 0 ? $urandom_range(elems, 0) : elems;
    chan_cut = $urandom_range(5, 0) == 0 ? $urandom_range(groups, 1) : groups;
    source = $urandom_range(9, 0);
    source = source < 8 ? QModel : (source == 8 ? QRandom : QExtreme);
    add_job(t, n, elems, group, ant_cut, chan_cut, source, YMixed);
  endtask

  // tenant reset as the csr runs it, with an optional job ready in the first cycle after it
  task automatic flush_tenant(int t, int extra, bit preload, int n_after, int elems_after);
    longint start;
    @(posedge clk);
    #1;
    cfg.tenant_flush[t] = 1'b1;
    done_seen[t] = 1'b0;
    ing_q[t].delete();
    q_todo[t].delete();
    q_held[t].delete();
    exp_q[t].delete();
    store_held[t] = 0;
    outstanding[t] = 0;
    start = cycle;
    @(posedge clk);
    @(posedge clk);
    while (!done_seen[t] && cycle - start < longint'(FlushLimit)) @(posedge clk);
    if (!done_seen[t]) begin
      $display("ERROR tenant %0d flush not done after %0d cycles", t, FlushLimit);
      errors++;
    end else begin
      $display("flush of tenant %0d done after %0d cycles", t, cycle - start);
    end
    repeat (extra) @(posedge clk);
    #1;
    qbuf_wptr[t] = 0;
    qbuf_used[t] = 0;
    slot_next[t] = 0;
    if (preload) begin
      flush_release[t] = 1'b1;
      add_job(t, n_after, elems_after, int'(min_group(4'(n_after))), 1 << 20, 1 << 20, QModel,
              YMixed);
      foreach (ing_q[t][i]) ing_q[t][i].shown = cycle;
    end
    @(posedge clk);
    #1;
    cfg.tenant_flush[t] = 1'b0;
    flush_release[t] = 1'b0;
    store_held[t] = 0;
    outstanding[t] = 0;
  endtask

  // rate at every layer count, one tenant alone, store never full
  longint rate_mean_x100[2][9];
  longint rate_min[2][9];
  longint rate_max[2][9];
  int rate_weights[2] = '{1, 15};

  task automatic rate_run(int slot, int weight, int n);
    int elems;
    longint intervals;
    elems = 256;
    cfg.weight[0] = WeightW'(weight);
    measure_on = 1'b1;
    measure_tenant = 0;
    measure_skip = 16;
    measure_count = 0;
    measure_min = 1 << 30;
    measure_max = 0;
    add_job(0, n, elems, int'(min_group(4'(n))), elems, 1 << 20, QModel, YModerate);
    wait_idle(40000, $sformatf("rate n=%0d", n));
    measure_on = 1'b0;
    rate_min[slot][n] = measure_min;
    rate_max[slot][n] = measure_max;
    intervals = longint'(measure_count) - longint'(measure_skip) - 64'sd1;
    rate_mean_x100[slot][n] = (measure_last - measure_first) * 100 / intervals;
    if (measure_last - measure_first > longint'(max_cycles(n)) * intervals) begin
      $display(
          "ERROR weight %0d n=%0d: mean element interval %0d.%02d cycles, the rate allows %0d",
          weight, n, rate_mean_x100[slot][n] / 100, rate_mean_x100[slot][n] % 100, max_cycles(n));
      errors++;
    end
  endtask

  // weighted share of two backlogged tenants, in rotation cycles. With cut_jobs each job of the
  // first tenant has one element of a larger group, so its buffer leaves with a release entry.
  task automatic share_run(int ta, int wa, int na, int tb, int wb, int nb, bit cut_jobs = 1'b0);
    real expected;
    real seen;
    longint total;
    int elems_a;
    int elems_b;
    int releases_before;
    int window_releases;
    cfg.weight[ta] = WeightW'(wa);
    cfg.weight[tb] = WeightW'(wb);
    elems_a = (ShareWarmup + ShareWindow) * wa / (wa + wb) / max_cycles(na) * 3 / 2 + 64;
    elems_b = (ShareWarmup + ShareWindow) * wb / (wa + wb) / max_cycles(nb) * 3 / 2 + 64;
    if (cut_jobs) begin
      elems_a = (ShareWarmup + ShareWindow) * wa / (wa + wb) / (max_cycles(na) + 1) * 3 / 2 + 64;
      for (int job = 0; job < elems_a; job++) begin
        add_job(ta, na, 2 * int'(min_group(4'(na))), int'(min_group(4'(na))), 1, 1, QModel,
                YModerate);
      end
    end else begin
      add_job(ta, na, elems_a, int'(min_group(4'(na))), elems_a, 1 << 20, QModel, YModerate);
    end
    add_job(tb, nb, elems_b, int'(min_group(4'(nb))), elems_b, 1 << 20, QModel, YModerate);
    repeat (ShareWarmup) @(posedge clk);
    #1;
    for (int t = 0; t < NumTenants; t++) share_cycles[t] = 0;
    releases_before = releases;
    share_on = 1'b1;
    repeat (ShareWindow) @(posedge clk);
    #1;
    share_on = 1'b0;
    window_releases = releases - releases_before;
    if (ing_q[ta].size() == 0 || ing_q[tb].size() == 0) begin
      $display("ERROR share run: a tenant ran dry inside the window");
      errors++;
    end
    if (cut_jobs && window_releases == 0) begin
      $display("ERROR share run: no release entry inside the window");
      errors++;
    end
    total = share_cycles[ta] + share_cycles[tb];
    expected = real'(wa) / real'(wa + wb);
    seen = real'(share_cycles[ta]) / real'(total);
    $display(
        "  t%0d w=%0d n=%0d: %0d cycles  t%0d w=%0d n=%0d: %0d cycles  share of t%0d %0.4f, rule %0.4f, charged cycles per cycle %0.3f, releases %0d",
        ta, wa, na, share_cycles[ta], tb, wb, nb, share_cycles[tb], ta, seen, expected,
        real'(total) / real'(ShareWindow), window_releases);
    if (seen < expected * (1.0 - ShareTolerance) || seen > expected * (1.0 + ShareTolerance) ||
        (1.0 - seen) < (1.0 - expected) * (1.0 - ShareTolerance) ||
        (1.0 - seen) > (1.0 - expected) * (1.0 + ShareTolerance)) begin
      $display("ERROR share of t%0d is %0.4f against %0.4f, beyond %0.0f %%", ta, seen, expected,
               100.0 * ShareTolerance);
      errors++;
    end
    wait_idle(100000, "share");
    cfg.weight[ta] = 4'd1;
    cfg.weight[tb] = 4'd1;
  endtask

  task automatic global_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    tb_run = 1'b0;
    writing = null;
    cfg.tenant_flush = '0;
    for (int t = 0; t < NumTenants; t++) begin
      q_todo[t].delete();
      q_held[t].delete();
      ing_q[t].delete();
      exp_q[t].delete();
      qbuf_wptr[t]   = 0;
      qbuf_used[t]   = 0;
      slot_next[t]   = 0;
      outstanding[t] = 0;
      store_held[t]  = 0;
      done_seen[t]   = 1'b0;
      flush_prev[t]  = 1'b0;
    end
    repeat (4) begin
      @(posedge clk);
      #1;
      if (vec_valid || qbuf_free != '0 || ant_rd_en || elem_pop != '0 || flush_done != '0) begin
        $display("ERROR cycle %0d: rotation output active in reset", cycle);
        errors++;
      end
    end
    add_job(1, 4, 64, 32, 64, 1 << 20, QModel, YMixed);
    foreach (ing_q[1][i]) ing_q[1][i].shown = cycle;
    tb_run = 1'b1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_first_cycle = q_wr_en && elem_valid[1];
  endtask

  function automatic int seed_of(string name);
    int hash = 5381;
    for (int i = 0; i < name.len(); i++) hash = hash * 33 + int'(name[i]);
    return hash;
  endfunction

  initial begin
    string seed_name;
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "unit_spt_rot";
    void'($urandom(seed_of(seed_name)));
    $display("seed %s", seed_name);
    errors = 0;
    cycle = 0;
    writing = null;
    write_col = 0;
    write_wait = 0;
    write_last = NumTenants - 1;
    releases = 0;
    apri_vectors = 0;
    saturated_lanes = 0;
    unused_lane_nonzero = 0;
    flushed_writes = 0;
    model_disagree = 0;
    first_cycle_writes = 0;
    tag_wrapped = 1'b0;
    measure_on = 1'b0;
    share_on = 1'b0;
    run_on = 1'b0;
    pop_percent = 50;
    elem_gap_max = 0;
    long_gap_percent = 0;
    long_gap_max = 0;
    q_gap_percent = 0;
    q_wait_max = 0;
    stale_garbage_cycles = 0;
    early_frees = 0;
    job_serial = 0;
    for (int t = 0; t < NumTenants; t++) begin
      next_tag[t] = 0;
      slot_next[t] = 0;
      qbuf_wptr[t] = 0;
      qbuf_used[t] = 0;
      flush_release[t] = 1'b0;
      flush_prev[t] = 1'b0;
      done_seen[t] = 1'b0;
      outstanding[t] = 0;
      outstanding_max[t] = 0;
      qbuf_used_max[t] = 0;
      store_held[t] = 0;
      pop_mode[t] = PopAlways;
      vectors[t] = 0;
      share_cycles[t] = 0;
      start_cycle[t] = -1;
    end
    next_tag[3] = 250;
    cfg = '0;
    cfg.tenant_en = '1;
    cfg.quantum = 16'd1024;
    for (int t = 0; t < NumTenants; t++) cfg.weight[t] = 4'd1;
    q_wr_tenant = '0;
    q_wr_buf = '0;
    q_wr_col = '0;
    q_wr_data = '0;
    q_commit_tenant = '0;
    q_commit_meta = '0;
    elem = '0;
    reset_first_cycle = 1'b0;
    stall_bursts = 1'b0;
    tb_run = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    tb_run = 1'b1;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // element interval per layer count
    for (int w = 0; w < 2; w++) begin
      for (int n = 1; n <= MaxLayers; n++) rate_run(w, rate_weights[w], n);
    end
    $display("steady-state element interval, one tenant, store never full (cycles):");
    $display("  n   rule   weight 1: mean  min  max   weight 15: mean  min  max");
    for (int n = 1; n <= MaxLayers; n++) begin
      $display("  %0d   %0d      %6.2f %4d %4d             %6.2f %4d %4d", n, max_cycles(n),
               real'(rate_mean_x100[0][n]) / 100.0, rate_min[0][n], rate_max[0][n],
               real'(rate_mean_x100[1][n]) / 100.0, rate_min[1][n], rate_max[1][n]);
    end
    cfg.weight[0] = 4'd1;

    // weighted share, weights 1 and 3
    $display("weighted share of two backlogged tenants:");
    share_run(0, 1, 4, 1, 3, 4);
    share_run(2, 1, 8, 3, 3, 2);
    share_run(1, 3, 8, 2, 1, 1);
    share_run(0, 1, 4, 3, 2, 4, 1'b1);
    share_run(2, 2, 2, 1, 1, 8, 1'b1);

    // saved credit: tenant 1 idles while tenant 0 runs alone, then it may burst one refill only
    add_job(0, 4, 900, 32, 900, 1 << 20, QModel, YModerate);
    repeat (1500) @(posedge clk);
    #1;
    run_on = 1'b1;
    run_tenant = 1;
    run_length = 0;
    run_max = 0;
    add_job(1, 4, 200, 32, 200, 1 << 20, QModel, YModerate);
    begin
      longint start;
      start = cycle;
      while (ing_q[1].size() > 0 && cycle - start < 20000) @(posedge clk);
    end
    run_on = 1'b0;
    $display("longest run of tenant 1 after an idle spell: %0d elements, one refill allows %0d",
             run_max, 32 / max_cycles(4) + 1);
    if (run_max > 32 / max_cycles(4) + 1) begin
      $display("ERROR tenant 1 saved more than one refill of credit while idle");
      errors++;
    end
    wait_idle(40000, "saved credit");

    // directed stale buffers: empty tail groups, a partial group, a hole inside a job
    add_job(0, 4, 100, 32, 40, 4, QModel, YMixed);
    add_job(0, 4, 64, 32, 64, 2, QModel, YMixed);
    add_job(1, 2, 64, 16, 20, 3, QModel, YMixed);
    add_job(1, 2, 64, 16, 0, 2, QModel, YMixed);
    add_job(1, 2, 16, 16, 16, 1, QModel, YMixed);
    add_job(2, 8, 200, 96, 200, 3, QModel, YMixed, 0, 10);
    next_tag[3] = 255;
    add_job(3, 3, 60, 24, 23, 3, QModel, YMixed);
    add_job(3, 3, 60, 24, 60, 3, QModel, YMixed);
    wait_idle(40000, "stale");

    // a job cut inside a group and a job without elements free their buffers with nothing after them
    add_job(0, 4, 96, 32, 48, 1 << 20, QModel, YMixed);
    add_job(0, 4, 96, 32, 0, 1 << 20, QModel, YMixed);
    wait_idle(20000, "cut job with nothing after it");

    // extreme codes saturate ybar
    add_job(0, 8, 96, 96, 96, 1, QExtreme, YExtreme);
    add_job(1, 5, 48, 48, 48, 1, QRandom, YMixed);
    add_job(2, 1, 8, 8, 8, 1, QExtreme, YMixed);
    wait_idle(20000, "extreme");

    // elements offered after long gaps, with random fields and read data while none is offered
    for (int t = 0; t < NumTenants; t++) begin
      cfg.weight[t] = WeightW'($urandom_range(15, 1));
      pop_mode[t]   = $urandom_range(1, 0) == 0 ? PopRandom : PopAlways;
    end
    pop_percent = 50;
    elem_gap_max = 3;
    long_gap_percent = 25;
    long_gap_max = 150;
    q_gap_percent = 10;
    q_wait_max = 10;
    for (int job = 0; job < 60; job++) add_random_job();
    wait_idle(400000, "gaps");
    $display("cycles with fields newer than a held group whose elements wait: %0d",
             stale_garbage_cycles);

    // random traffic on four tenants with backpressure, then tenants 2 and 3 flushed in mid-traffic
    for (int t = 0; t < NumTenants; t++) begin
      cfg.weight[t] = WeightW'($urandom_range(15, 1));
      pop_mode[t]   = $urandom_range(1, 0) == 0 ? PopRandom : PopAlways;
    end
    pop_percent = 30;
    elem_gap_max = 6;
    long_gap_percent = 5;
    long_gap_max = 60;
    q_gap_percent = 20;
    q_wait_max = 30;
    stall_bursts = 1'b1;
    for (int job = 0; job < 120; job++) add_random_job();
    for (int t = 0; t < NumTenants; t++) add_job(t, 2, 16, 16, 16, 1, QModel, YMixed);
    repeat (3000) @(posedge clk);
    if (ing_q[2].size() == 0) begin
      $display("ERROR tenant 2 idle at its flush");
      errors++;
    end
    flush_tenant(2, 3, 1'b1, 4, 96);
    repeat (4000) @(posedge clk);
    if (ing_q[3].size() == 0) begin
      $display("ERROR tenant 3 idle at its flush");
      errors++;
    end
    flush_tenant(3, 0, 1'b1, 7, 160);
    wait_idle(400000, "random");
    stall_bursts = 1'b0;
    repeat (2000) @(posedge clk);

    // tenant 0 stalls its store: credits run out, the others keep going, then a flush
    for (int t = 0; t < NumTenants; t++) pop_mode[t] = PopAlways;
    elem_gap_max = 0;
    long_gap_percent = 0;
    q_gap_percent = 0;
    q_wait_max = 0;
    pop_mode[0] = PopStall;
    for (int t = 0; t < NumTenants; t++) cfg.weight[t] = 4'd1;
    add_job(0, 2, 200, 16, 200, 1 << 20, QModel, YMixed);
    for (int t = 1; t < NumTenants; t++) add_job(t, 4, 480, 32, 480, 1 << 20, QModel, YMixed);
    begin
      longint start;
      int others;
      start = cycle;
      while (outstanding[0] < Credits && cycle - start < 10000) @(posedge clk);
      others = vectors[1] + vectors[2] + vectors[3];
      repeat (300) @(posedge clk);
      if (outstanding[0] != Credits) begin
        $display("ERROR tenant 0 holds %0d store entries with its pops stalled, expected %0d",
                 outstanding[0], Credits);
        errors++;
      end
      if (vectors[1] + vectors[2] + vectors[3] == others) begin
        $display("ERROR the other tenants stopped while tenant 0 had no credit");
        errors++;
      end
    end
    flush_tenant(0, 0, 1'b1, 2, 160);
    begin
      longint start;
      start = cycle;
      while (outstanding[0] < Credits && cycle - start < 10000) @(posedge clk);
      repeat (100) @(posedge clk);
      if (outstanding[0] != Credits) begin
        $display("ERROR after its flush tenant 0 holds %0d store entries, its credits are %0d",
                 outstanding[0], Credits);
        errors++;
      end
    end
    pop_mode[0] = PopAlways;
    wait_idle(100000, "credit flush");

    // flushes that catch an element in the rotation pipeline, ended as soon as done allows
    for (int t = 0; t < NumTenants; t++) add_job(t, 8, 400, 96, 400, 1 << 20, QModel, YMixed);
    for (int delay = 0; delay < 8; delay++) begin
      int t;
      longint start;
      t = delay % NumTenants;
      start = cycle;
      repeat (50) @(posedge clk);
      #1;
      while (start_cycle[t] != cycle && cycle - start < 5000) begin
        @(posedge clk);
        #1;
      end
      if (start_cycle[t] != cycle) begin
        $display("ERROR no element of tenant %0d started before its flush", t);
        errors++;
      end
      repeat (delay) @(posedge clk);
      flush_tenant(t, 0, 1'b1, $urandom_range(8, 1), 400);
    end
    wait_idle(100000, "flush in flight");

    // flush of an idle tenant
    flush_tenant(1, 5, 1'b0, 1, 0);
    add_job(1, 6, 64, 64, 64, 1, QModel, YMixed);
    wait_idle(20000, "idle flush");

    // global reset in mid-traffic, with a job waiting for the first cycle after it
    for (int t = 0; t < NumTenants; t++) add_job(t, 4, 200, 32, 200, 1 << 20, QModel, YMixed);
    repeat (1500) @(posedge clk);
    global_reset();
    pop_mode[2] = PopStall;
    for (int t = 0; t < NumTenants; t++) add_job(t, 3, 120, 24, 120, 1 << 20, QModel, YMixed);
    begin
      longint start;
      start = cycle;
      while (outstanding[2] < Credits && cycle - start < 10000) @(posedge clk);
      repeat (100) @(posedge clk);
      if (outstanding[2] != Credits) begin
        $display("ERROR after the reset tenant 2 holds %0d store entries, its credits are %0d",
                 outstanding[2], Credits);
        errors++;
      end
    end
    pop_mode[2] = PopAlways;
    wait_idle(100000, "global reset");

    for (int t = 0; t < NumTenants; t++) begin
      if (qbuf_used[t] != 0) begin
        $display("ERROR tenant %0d still holds %0d Q buffers at the end", t, qbuf_used[t]);
        errors++;
      end
    end

    $display("store entries per tenant: %0d %0d %0d %0d, releases %0d, saturated lanes %0d",
             vectors[0], vectors[1], vectors[2], vectors[3], releases, saturated_lanes);
    $display("most entries held per tenant: %0d %0d %0d %0d", outstanding_max[0],
             outstanding_max[1], outstanding_max[2], outstanding_max[3]);
    $display("most Q buffers held per tenant: %0d %0d %0d %0d", qbuf_used_max[0], qbuf_used_max[1],
             qbuf_used_max[2], qbuf_used_max[3]);
    for (int t = 0; t < NumTenants; t++) begin
      if (qbuf_used_max[t] != QBuffers) begin
        $display("ERROR tenant %0d never held all %0d Q buffers", t, QBuffers);
        errors++;
      end
    end
    $display("writes dropped in flushes %0d, Q writes in the first cycle after a flush %0d",
             flushed_writes, first_cycle_writes);
    $display("entries with a nonzero lane at or above n: %0d", unused_lane_nonzero);
    $display("model and interface formula disagree on %0d lanes", model_disagree);
    $display("entries with an a-priori block: %0d", apri_vectors);
    $display("Q buffers freed while an element of their group waited: %0d", early_frees);
    if (stale_garbage_cycles == 0) begin
      $display("ERROR no cycle offered nothing while the fields were newer than a held group");
      errors++;
    end
    if (apri_vectors == 0) begin
      $display("ERROR no entry carried an a-priori block");
      errors++;
    end
    if (releases == 0 || saturated_lanes == 0 || first_cycle_writes == 0 || !tag_wrapped ||
        !reset_first_cycle) begin
      $display(
          "ERROR the traffic missed a release, a saturated lane, a write right after a flush or a reset, or a tag wrap");
      errors++;
    end
    errors += model_disagree;
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  // store stalls of a random tenant during the random traffic
  initial begin
    forever begin
      @(posedge clk);
      if (stall_bursts) begin
        int t;
        int saved;
        t = $urandom_range(3, 0);
        saved = pop_mode[t];
        pop_mode[t] = PopStall;
        repeat ($urandom_range(1500, 100)) @(posedge clk);
        pop_mode[t] = saved;
        repeat ($urandom_range(1000, 100)) @(posedge clk);
      end
    end
  end

  initial begin
    #20000000;
    $display("FAIL watchdog");
    $finish;
  end

endmodule

module tb_spt_egress;

  import spt_pkg::*;
  import spt_egress_pkg::*;

  // a ring of element records, far more than the 1,024 reorder entries and 128 contexts in use
  localparam int MaxElements = 16384;
  localparam int FlushLimit = 2048;
  localparam int SettleCycles = 12;
  localparam int IdleLimit = 8;
  localparam int EventLatency = 2;
  localparam int WatchdogCycles = 3_000_000;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;
  localparam longint LongAgo = -1000;

  // output pick rule: result to candidate, and pick to pick of one tenant
  localparam int CompleteToPick = 6;
  localparam int PickGap = 5;
  localparam int PickGapFourBeats = 6;

  // consumer modes
  localparam int ReadyRuns = 0;
  localparam int ReadyAlways = 1;
  localparam int ReadyCoin = 2;

  // tenant reset timings against the output
  localparam int ResetAny = 0;
  localparam int ResetHeld = 1;
  localparam int ResetHalf = 2;

  logic clk = 1'b1;
  logic boot_n = 1'b1;
  logic run_rst_n = 1'b1;
  logic rst_n;
  logic [NumTenants-1:0] flush_bits;
  spt_cfg_t cfg;
  logic [NumEngines-1:0] res_valid;
  spt_result_beat_t [NumEngines-1:0] res;
  logic [NumEngines-1:0] res_ready;
  logic [LlrDataW-1:0] tdata;
  logic [LlrKeepW-1:0] tkeep;
  logic [TenantW-1:0] tdest;
  logic [OutUserW-1:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
  logic [NumTenants-1:0] tenant_ready;
  logic [NumTenants-1:0] rob_free;
  logic sent_valid;
  spt_tenant_t sent_tenant;
  spt_tag_t sent_tag;
  logic [NumTenants-1:0] elem_out;
  logic [NumTenants-1:0] exhausted_out;
  logic [NumTenants-1:0] flush_done;

  always #1 clk = ~clk;

  assign rst_n = boot_n && run_rst_n;

  // Power up with the reset released and assert it at the first falling clock edge. A reset that is
  // low from time 0 has no falling edge in simulation, so the flops would keep their random start
  // values until the first rising edge.
  initial @(negedge clk) boot_n = 1'b0;

  always_comb begin
    cfg = '0;
    cfg.tenant_en = '1;
    cfg.quantum = 16'd1024;
    cfg.tenant_flush = flush_bits;
  end

  spt_egress u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_i                 (cfg),
      .eng_egr_res_valid_i   (res_valid),
      .eng_egr_res_i         (res),
      .egr_eng_res_ready_o   (res_ready),
      .m_axis_llr_tdata_o    (tdata),
      .m_axis_llr_tkeep_o    (tkeep),
      .m_axis_llr_tdest_o    (tdest),
      .m_axis_llr_tuser_o    (tuser),
      .m_axis_llr_tlast_o    (tlast),
      .m_axis_llr_tvalid_o   (tvalid),
      .m_axis_llr_tready_i   (tready),
      .llr_tenant_ready_i    (tenant_ready),
      .egr_sch_rob_free_o    (rob_free),
      .egr_desc_sent_valid_o (sent_valid),
      .egr_desc_sent_tenant_o(sent_tenant),
      .egr_desc_sent_tag_o   (sent_tag),
      .egr_csr_elem_out_o    (elem_out),
      .egr_csr_exhausted_o   (exhausted_out),
      .egr_csr_flush_done_o  (flush_done)
  );

  // elements sent to the egress
  int element_tenant[MaxElements];
  int element_rob[MaxElements];
  int element_beats[MaxElements];
  int element_bytes_last[MaxElements];
  int element_tag[MaxElements];
  bit element_last_of_job[MaxElements];
  bit element_exhausted[MaxElements];
  logic [LlrDataW-1:0] element_data[MaxElements][RobBeats];
  longint element_finish[MaxElements];
  longint element_complete[MaxElements];
  int element_count;

  // scoreboard state
  longint cycle;
  int errors;
  int expected[NumTenants][$];
  int allocated[NumTenants];
  int freed[NumTenants];
  int started[NumTenants];
  int rob_next[NumTenants];
  int tag_next[NumTenants];
  int job_left[NumTenants];

  // engine ports
  int port_pending[NumEngines][$];
  int port_active[NumEngines];
  int port_beat[NumEngines];
  int port_gap[NumEngines];
  longint port_wait[NumEngines];

  // output side
  bit out_active;
  int out_element;
  int out_beat;
  bit out_bubble;
  bit out_hold;
  logic [LlrDataW-1:0] hold_data;
  logic [LlrKeepW-1:0] hold_keep;
  logic [TenantW-1:0] hold_dest;
  logic [OutUserW-1:0] hold_user;
  logic hold_last;
  logic [NumTenants-1:0] ready_before;
  longint last_start[NumTenants];
  longint last_end[NumTenants];
  longint last_pick[NumTenants];
  longint ready_since[NumTenants];
  longint waiting_since[NumTenants];
  longint settle_from[NumTenants];
  longint idle_since;

  // expected events
  int sent_queue_tenant[$];
  int sent_queue_tag[$];
  longint sent_queue_cycle[$];
  longint elem_queue[NumTenants][$];
  longint exhausted_queue[NumTenants][$];

  // tenant resets
  longint flush_start[NumTenants];
  int flush_stalls[NumTenants];
  bit flush_request[NumTenants];
  bit flush_live[NumTenants];
  int flush_timing[NumTenants];
  longint reset_end[NumTenants];
  bit issue_at_end[NumTenants];

  // stimulus knobs
  bit issue_enable;
  int issue_percent;
  int size_fixed;
  int latency_fixed;
  bit latency_short;
  int consumer_mode;
  int tready_mode;
  bit force_ready;
  logic [NumTenants-1:0] forced_ready;
  bit force_tready;
  logic forced_tready;
  int ready_left[NumTenants];
  int tready_left;
  int reset_per_million;
  bit pulse_pending;
  int pulse_tenant;
  int pulse_state;
  bit pulse_late;
  bit global_reset_request;
  int global_reset_length;
  int global_reset_left;
  bit first_cycle_issue;
  longint perf_interval_max;
  longint perf_interval_sum;
  int perf_intervals;
  int perf_tenant;
  longint perf_previous;

  // coverage of the scenarios
  int sizes_sent[RobBeats+1];
  int resets_total;
  int resets_held;
  int resets_half;
  int resets_first_beat;
  int resets_idle;
  int resets_full;
  int flush_beats_taken;
  int rob_full_hits;
  int rob_wraps;
  int global_resets;
  int first_cycle_beats;
  int pick_checks;
  int stale_cases;
  int contested_picks;
  int tready_stalls_long;
  int max_event_latency;
  int max_flush_cycles;
  int max_port_wait;
  bit trace;
  int seed;

  // output pick rule
  bit rule_on;
  int rule_last;
  longint chosen_cycle[NumTenants];
  int chosen_beats[NumTenants];
  int started_now;
  int started_beats;
  int rule_choice;
  logic [NumTenants-1:0] rule_candidates;
  bit rule_free;
  int rule_picks;
  int rule_contested;
  int rule_breaks;
  int rule_missed;
  int rule_unasked;
  int rule_passed;
  longint started_complete;
  longint fastest_after_result;
  longint fastest_pick_gap[RobBeats+1];
  longint trace_from;
  longint trace_to;

  task automatic fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // bytes on the last beat, always even
  function automatic int last_beat_bytes();
    return 2 * $urandom_range(8, 1);
  endfunction

  function automatic int random_latency();
    int draw;
    if (latency_fixed >= 0) return latency_fixed;
    if (latency_short) return $urandom_range(12);
    draw = $urandom_range(99);
    if (draw < 70) return $urandom_range(200, 4);
    if (draw < 95) return $urandom_range(1500, 200);
    return $urandom_range(5000, 1500);
  endfunction

  function automatic int contexts_held(int engine);
    return port_pending[engine].size() + (port_active[engine] >= 0 ? 1 : 0);
  endfunction

  function automatic logic [LlrKeepW-1:0] keep_of(int id, int beat);
    if (beat == element_beats[id] - 1) return LlrKeepW'((17'(1) << element_bytes_last[id]) - 1);
    return '1;
  endfunction

  function automatic logic [OutUserW-1:0] user_of(int id);
    return {element_exhausted[id], element_last_of_job[id], 8'(element_tag[id])};
  endfunction

  // allocate a reorder entry and hand the element to an engine with a free context
  function automatic int issue(int tenant, int beats, int latency, longint now);
    int id;
    int engine;
    int choices[$];
    for (int e = 0; e < NumEngines; e++) begin
      if (contexts_held(e) < NumContexts) choices.push_back(e);
    end
    if (choices.size() == 0) return -1;
    engine = choices[$urandom_range(choices.size()-1)];
    id = element_count % MaxElements;
    element_count++;
    if (job_left[tenant] == 0) begin
      tag_next[tenant] = (tag_next[tenant] + 1) % 256;
      job_left[tenant] = $urandom_range(24, 1);
    end
    element_tenant[id] = tenant;
    element_rob[id] = rob_next[tenant];
    element_beats[id] = beats;
    element_bytes_last[id] = last_beat_bytes();
    element_tag[id] = tag_next[tenant];
    element_last_of_job[id] = job_left[tenant] == 1;
    element_exhausted[id] = $urandom_range(9) == 0;
    for (int b = 0; b < RobBeats; b++) begin
      element_data[id][b] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    element_finish[id]   = now + latency;
    element_complete[id] = Never;
    job_left[tenant]--;
    if (rob_next[tenant] == RobDepth - 1) rob_wraps++;
    rob_next[tenant] = (rob_next[tenant] + 1) % RobDepth;
    allocated[tenant]++;
    expected[tenant].push_back(id);
    port_pending[engine].push_back(id);
    return id;
  endfunction

  function automatic int outstanding(int tenant);
    return allocated[tenant] - freed[tenant];
  endfunction

  function automatic bit flushing(int tenant);
    return cfg.tenant_flush[tenant];
  endfunction

  // forget every element of a tenant in the engines
  task automatic kill_tenant(int tenant);
    for (int e = 0; e < NumEngines; e++) begin
      int keep[$];
      for (int i = 0; i < port_pending[e].size(); i++) begin
        if (element_tenant[port_pending[e][i]] != tenant) keep.push_back(port_pending[e][i]);
      end
      port_pending[e] = keep;
      if (port_active[e] >= 0 && element_tenant[port_active[e]] == tenant) begin
        port_active[e] = -1;
        port_gap[e] = 0;
      end
    end
  endtask

  task automatic clear_tenant(int tenant);
    expected[tenant].delete();
    allocated[tenant] = 0;
    freed[tenant] = 0;
    started[tenant] = 0;
    rob_next[tenant] = 0;
    elem_queue[tenant].delete();
    exhausted_queue[tenant].delete();
    last_pick[tenant] = -1;
    last_start[tenant] = -1;
    last_end[tenant] = -1;
    waiting_since[tenant] = Never;
    settle_from[tenant] = cycle + 1;
  endtask

  task automatic clear_all();
    for (int t = 0; t < NumTenants; t++) begin
      clear_tenant(t);
      job_left[t] = 0;
      flush_request[t] = 1'b0;
      flush_live[t] = 1'b0;
      flush_start[t] = -1;
      issue_at_end[t] = 1'b0;
    end
    for (int e = 0; e < NumEngines; e++) begin
      port_pending[e].delete();
      port_active[e] = -1;
      port_beat[e] = 0;
      port_gap[e] = 0;
      port_wait[e] = 0;
    end
    sent_queue_tenant.delete();
    sent_queue_tag.delete();
    sent_queue_cycle.delete();
    out_active = 1'b0;
    out_hold = 1'b0;
    out_element = -1;
    idle_since = cycle;
  endtask

  // engine result beats taken in this cycle
  task automatic sample_engines();
    for (int e = 0; e < NumEngines; e++) begin
      if (!res_valid[e]) port_wait[e] = 0;
      if (res_valid[e] && !res_ready[e]) begin
        port_wait[e]++;
        if (port_wait[e] > max_port_wait) max_port_wait = int'(port_wait[e]);
        if (port_wait[e] == NumEngines) begin
          fail($sformatf("engine %0d has waited %0d cycles for its grant", e, NumEngines));
        end
      end
      if (res_valid[e] && res_ready[e]) begin
        int id;
        id = port_active[e];
        port_wait[e] = 0;
        if (trace) begin
          $display("%0d engine %0d tenant %0d entry %0d beat %0d of %0d last %0b bytes %0d", cycle,
                   e, element_tenant[id], element_rob[id], port_beat[e], element_beats[id],
                   res[e].last, res[e].bytes);
        end
        if (flushing(element_tenant[id])) flush_beats_taken++;
        port_beat[e]++;
        if (port_beat[e] == element_beats[id]) begin
          element_complete[id] = cycle;
          port_active[e] = -1;
          port_beat[e] = 0;
        end
        port_gap[e] = $urandom_range(9) < 7 ? 0 : $urandom_range(3, 1);
      end
    end
  endtask

  // output port against the reference
  task automatic sample_output();
    if (cycle >= trace_from && cycle <= trace_to) begin
      $display(
          "%0d out valid %0b ready %0b dest %0d last %0b tenant ready %4b waiting %0d %0d %0d %0d",
          cycle, tvalid, tready, tdest, tlast, tenant_ready, waiting_since[0] != Never,
          waiting_since[1] != Never, waiting_since[2] != Never, waiting_since[3] != Never);
    end
    if (out_hold) begin
      if (!tvalid) fail("TVALID dropped while TREADY was low");
      else if (tdata != hold_data || tkeep != hold_keep || tdest != hold_dest ||
               tuser != hold_user || tlast != hold_last) begin
        fail("output beat changed while TREADY was low");
      end
    end
    out_hold  = tvalid && !tready;
    hold_data = tdata;
    hold_keep = tkeep;
    hold_dest = tdest;
    hold_user = tuser;
    hold_last = tlast;

    if (!tvalid) begin
      if (out_active && !out_bubble) begin
        fail($sformatf("gap inside an element of tenant %0d after beat %0d", tdest, out_beat));
        out_bubble = 1'b1;
      end
      return;
    end
    idle_since = cycle + 1;

    // first beat of an element
    if (!out_active) begin
      int t;
      t = int'(tdest);
      out_active = 1'b1;
      out_bubble = 1'b0;
      out_beat = 0;
      out_element = -1;
      check_pick(t, cycle - 1);
      if (!ready_before[t]) begin
        fail($sformatf("element of tenant %0d started without llr_tenant_ready the cycle before", t
             ));
      end
      if (flushing(t) && cycle > flush_start[t]) begin
        fail($sformatf(
             "element of tenant %0d started %0d cycles into its reset", t, cycle - flush_start[t]));
      end
      if (flushing(t) && cycle == flush_start[t]) resets_first_beat++;
      if (expected[t].size() == 0) begin
        fail($sformatf(
             "element of tenant %0d (tag %0d) that was never sent to the egress", t, tuser[7:0]));
      end else begin
        out_element = expected[t].pop_front();
        if (element_complete[out_element] > cycle) begin
          fail($sformatf(
               "tenant %0d entry %0d started before its last beat arrived",
               t,
               element_rob[out_element]
               ));
        end
      end
      last_pick[t] = cycle - 1;
      last_start[t] = cycle;
      started_now = t;
      started_beats = out_element >= 0 ? element_beats[out_element] : 1;
      started_complete = out_element >= 0 ? element_complete[out_element] : Never;
      started[t]++;
      if (perf_tenant == t) begin
        if (perf_previous >= 0) begin
          perf_intervals++;
          perf_interval_sum += cycle - perf_previous;
          if (cycle - perf_previous > perf_interval_max) perf_interval_max = cycle - perf_previous;
        end
        perf_previous = cycle;
      end
    end

    if (out_element >= 0) begin
      int id;
      logic [LlrKeepW-1:0] keep;
      id   = out_element;
      keep = keep_of(id, out_beat);
      if (int'(tdest) != element_tenant[id]) begin
        fail($sformatf("TDEST %0d inside an element of tenant %0d", tdest, element_tenant[id]));
      end
      if (tkeep != keep) begin
        fail($sformatf(
             "tenant %0d entry %0d beat %0d TKEEP %04x, expected %04x",
             element_tenant[id],
             element_rob[id],
             out_beat,
             tkeep,
             keep
             ));
      end
      if (tlast != (out_beat == element_beats[id] - 1)) begin
        fail($sformatf(
             "tenant %0d entry %0d beat %0d TLAST %0b of %0d beats",
             element_tenant[id],
             element_rob[id],
             out_beat,
             tlast,
             element_beats[id]
             ));
      end
      if (tuser != user_of(id)) begin
        fail($sformatf(
             "tenant %0d entry %0d beat %0d TUSER %03x, expected %03x",
             element_tenant[id],
             element_rob[id],
             out_beat,
             tuser,
             user_of(
                 id
             )
             ));
      end
      for (int i = 0; i < LlrKeepW; i++) begin
        if (keep[i] && tdata[8*i+:8] != element_data[id][out_beat][8*i+:8]) begin
          fail($sformatf(
               "tenant %0d entry %0d beat %0d byte %0d: %02x, expected %02x",
               element_tenant[id],
               element_rob[id],
               out_beat,
               i,
               tdata[8*i+:8],
               element_data[id][out_beat][8*i+:8]
               ));
          break;
        end
      end
    end

    if (!tready) begin
      if (flushing(int'(tdest))) flush_stalls[int'(tdest)]++;
      return;
    end

    // beat taken
    if (tlast || (out_element >= 0 && out_beat == element_beats[out_element] - 1) ||
        out_beat == RobBeats - 1) begin
      int t;
      t = int'(tdest);
      if (out_element >= 0) begin
        sizes_sent[element_beats[out_element]]++;
        if (!flushing(t)) begin
          sent_queue_tenant.push_back(t);
          sent_queue_tag.push_back(element_tag[out_element]);
          sent_queue_cycle.push_back(cycle);
          elem_queue[t].push_back(cycle);
          if (element_exhausted[out_element]) exhausted_queue[t].push_back(cycle);
        end
      end
      last_end[t] = cycle;
      out_active  = 1'b0;
      out_element = -1;
    end else begin
      out_beat++;
    end
  endtask

  // round robin among tenants with a complete head and the ready bit high
  function automatic bit eligible(int t, longint now);
    if (flushing(t) || !tenant_ready[t] || expected[t].size() == 0) return 1'b0;
    if (out_active && int'(hold_dest) == t) return 1'b0;
    if (element_complete[expected[t][0]] > now - SettleCycles) return 1'b0;
    if (last_end[t] > now - SettleCycles) return 1'b0;
    if (ready_since[t] > now - SettleCycles) return 1'b0;
    if (settle_from[t] > now - SettleCycles) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_pick(int t, longint pick);
    if (last_pick[t] < 0) return;
    pick_checks++;
    for (int u = 0; u < NumTenants; u++) begin
      if (u != t && waiting_since[u] <= pick) begin
        contested_picks++;
        break;
      end
    end
    for (int u = 0; u < NumTenants; u++) begin
      if (u != t && waiting_since[u] <= last_pick[t]) begin
        fail($sformatf(
             "tenant %0d picked at %0d and %0d while tenant %0d waited with a complete head since %0d",
             t,
             last_pick[t],
             pick,
             u,
             waiting_since[u]
             ));
        $display(
            "  tenant %0d: head entry %0d complete at %0d, last element ended at %0d, ready since %0d",
            u, element_rob[expected[u][0]], element_complete[expected[u][0]], last_end[u],
            ready_since[u]);
      end
    end
  endtask

  task automatic update_waiting();
    for (int t = 0; t < NumTenants; t++) begin
      if (!eligible(t, cycle)) waiting_since[t] = Never;
      else if (waiting_since[t] == Never) waiting_since[t] = cycle;
      if (!out_active && waiting_since[t] != Never && cycle - waiting_since[t] >= IdleLimit &&
          cycle - idle_since >= IdleLimit) begin
        fail($sformatf(
             "tenant %0d has waited %0d cycles with a complete head on an idle output",
             t,
             cycle - waiting_since[t]
             ));
        waiting_since[t] = Never;
      end
    end
  endtask

  // candidate of the output pick rule in cycle now
  function automatic bit candidate(int t, longint now);
    int gap;
    if (!tenant_ready[t] || flushing(t) || expected[t].size() == 0) return 1'b0;
    if (element_complete[expected[t][0]] > now - CompleteToPick) return 1'b0;
    gap = chosen_beats[t] == RobBeats ? PickGapFourBeats : PickGap;
    return chosen_cycle[t] <= now - gap;
  endfunction

  task automatic clear_rule();
    rule_last = 0;
    rule_choice = -1;
    rule_candidates = '0;
    rule_free = 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      chosen_cycle[t] = LongAgo;
      chosen_beats[t] = 1;
    end
  endtask

  function automatic string rule_state(int t);
    if (expected[t].size() == 0) return $sformatf("tenant %0d: no element", t);
    return $sformatf(
        "tenant %0d: ready %0b, reset %0b, head entry %0d complete at %0d, previous chosen at %0d (%0d beats)",
        t,
        tenant_ready[t],
        flushing(
            t
        ),
        element_rob[expected[t][0]],
        element_complete[expected[t][0]],
        chosen_cycle[t],
        chosen_beats[t]
    );
  endfunction

  // the element that started in this cycle against the rule of the cycle before
  task automatic check_rule();
    longint pick;
    pick = cycle - 1;
    if (started_now < 0 && rule_choice < 0) return;
    rule_picks++;
    if ($countones(rule_candidates) > 1) rule_contested++;
    if (started_now == rule_choice) return;
    rule_breaks++;
    if (started_now < 0) begin
      rule_missed++;
      fail($sformatf(
           "seed %0d cycle %0d: output free with candidates %b after tenant %0d, no element chosen, expected tenant %0d",
           seed,
           pick,
           rule_candidates,
           rule_last,
           rule_choice
           ));
    end else if (rule_choice < 0) begin
      rule_unasked++;
      fail($sformatf(
           "seed %0d cycle %0d: tenant %0d chosen with candidates %b and the output %0s",
           seed,
           pick,
           started_now,
           rule_candidates,
           rule_free ? "free" : "busy"
           ));
    end else begin
      rule_passed++;
      fail($sformatf(
           "seed %0d cycle %0d: tenant %0d chosen with candidates %b after tenant %0d, passing over tenant %0d",
           seed,
           pick,
           started_now,
           rule_candidates,
           rule_last,
           rule_choice
           ));
    end
    if (rule_breaks <= 5) begin
      for (int t = 0; t < NumTenants; t++) $display("  %s", rule_state(t));
    end
  endtask

  // the pick that the rule makes in this cycle
  task automatic update_rule();
    if (started_now >= 0) begin
      if (cycle - 1 - started_complete < fastest_after_result) begin
        fastest_after_result = cycle - 1 - started_complete;
      end
      if (chosen_cycle[started_now] != LongAgo &&
          cycle - 1 - chosen_cycle[started_now] < fastest_pick_gap[chosen_beats[started_now]]) begin
        fastest_pick_gap[chosen_beats[started_now]] = cycle - 1 - chosen_cycle[started_now];
      end
      rule_last = started_now;
      chosen_cycle[started_now] = cycle - 1;
      chosen_beats[started_now] = started_beats;
    end
    rule_free   = !tvalid || (tlast && tready);
    rule_choice = -1;
    for (int t = 0; t < NumTenants; t++) rule_candidates[t] = candidate(t, cycle);
    if (!rule_free) return;
    for (int i = 1; i <= NumTenants; i++) begin
      int t;
      t = (rule_last + i) % NumTenants;
      if (rule_candidates[t]) begin
        rule_choice = t;
        break;
      end
    end
  endtask

  // events of the element sent, at its last beat
  task automatic sample_events();
    if (sent_valid) begin
      if (sent_queue_tenant.size() == 0) begin
        fail($sformatf("sent event of tenant %0d tag %0d without an element", sent_tenant, sent_tag
             ));
      end else begin
        int latency;
        latency = int'(cycle - sent_queue_cycle[0]);
        if (int'(sent_tenant) != sent_queue_tenant[0] || int'(sent_tag) != sent_queue_tag[0]) begin
          fail($sformatf(
               "sent event of tenant %0d tag %0d, expected tenant %0d tag %0d",
               sent_tenant,
               sent_tag,
               sent_queue_tenant[0],
               sent_queue_tag[0]
               ));
        end
        if (latency > max_event_latency) max_event_latency = latency;
        void'(sent_queue_tenant.pop_front());
        void'(sent_queue_tag.pop_front());
        void'(sent_queue_cycle.pop_front());
      end
    end
    if (sent_queue_cycle.size() > 0 && cycle - sent_queue_cycle[0] >= EventLatency) begin
      fail($sformatf("no sent event for tenant %0d tag %0d", sent_queue_tenant[0], sent_queue_tag[0]
           ));
      void'(sent_queue_tenant.pop_front());
      void'(sent_queue_tag.pop_front());
      void'(sent_queue_cycle.pop_front());
    end

    for (int t = 0; t < NumTenants; t++) begin
      if (elem_out[t]) begin
        if (elem_queue[t].size() == 0) fail($sformatf("element counter event of tenant %0d", t));
        else void'(elem_queue[t].pop_front());
      end
      if (exhausted_out[t]) begin
        if (exhausted_queue[t].size() == 0) begin
          fail($sformatf("exhausted counter event of tenant %0d", t));
        end else begin
          void'(exhausted_queue[t].pop_front());
        end
      end
      if (elem_queue[t].size() > 0 && cycle - elem_queue[t][0] >= EventLatency) begin
        fail($sformatf("no element counter event of tenant %0d", t));
        void'(elem_queue[t].pop_front());
      end
      if (exhausted_queue[t].size() > 0 && cycle - exhausted_queue[t][0] >= EventLatency) begin
        fail($sformatf("no exhausted counter event of tenant %0d", t));
        void'(exhausted_queue[t].pop_front());
      end

      // retired entries
      // a free may come in the pick cycle, one cycle ahead of the first beat
      if (freed[t] > started[t]) begin
        fail($sformatf(
             "tenant %0d freed %0d entries with %0d elements started", t, freed[t], started[t]));
        freed[t] = started[t];
      end
      if (rob_free[t] && !flushing(t)) begin
        if (freed[t] + 1 > allocated[t]) fail($sformatf("tenant %0d freed an unused entry", t));
        freed[t]++;
      end
      if (outstanding(t) == RobDepth) rob_full_hits++;
    end
  endtask

  // tenant reset as the register block runs it
  task automatic sample_flush();
    for (int t = 0; t < NumTenants; t++) begin
      if (flush_done[t] && !flushing(
              t
          ) && !(flush_start[t] >= 0 && reset_end[t] == cycle - 1)) begin
        fail($sformatf("flush done of tenant %0d outside its reset", t));
      end
      if (!flushing(t)) continue;
      if (flush_done[t] && out_active && int'(hold_dest) == t) begin
        fail($sformatf("flush done of tenant %0d while its element is on the output", t));
      end
      if (cycle - flush_start[t] + 1 > FlushLimit + flush_stalls[t] && cycle % 1024 == 0) begin
        fail($sformatf(
             "reset of tenant %0d has lasted %0d cycles with %0d stalled",
             t,
             cycle - flush_start[t] + 1,
             flush_stalls[t]
             ));
      end
      if (flush_done[t] && cycle - flush_start[t] >= 2) begin
        int length;
        length = int'(cycle - flush_start[t] + 1);
        if (length > max_flush_cycles) max_flush_cycles = length;
        if (length > FlushLimit + flush_stalls[t]) begin
          fail($sformatf(
               "reset of tenant %0d took %0d cycles with %0d stalled", t, length, flush_stalls[t]));
        end
        flush_bits[t] <= 1'b0;
        flush_live[t] = 1'b0;
        reset_end[t]  = cycle;
        clear_tenant(t);
      end
    end
  endtask

  // stimulus for the next cycle
  task automatic drive_consumer();
    for (int t = 0; t < NumTenants; t++) begin
      logic level;
      level = tenant_ready[t];
      unique case (consumer_mode)
        ReadyAlways: level = 1'b1;
        ReadyCoin:   level = 1'($urandom_range(1));
        default: begin
          if (ready_left[t] > 0) ready_left[t]--;
          else begin
            level = !level;
            if (level) ready_left[t] = $urandom_range(120, 1);
            else if ($urandom_range(60) == 0) ready_left[t] = $urandom_range(5000, 500);
            else ready_left[t] = $urandom_range(20, 1);
          end
        end
      endcase
      if (force_ready) level = forced_ready[t];
      if (level && !tenant_ready[t]) ready_since[t] = cycle + 1;
      tenant_ready[t] <= level;
    end

    begin
      logic level;
      level = tready;
      unique case (tready_mode)
        ReadyAlways: level = 1'b1;
        ReadyCoin:   level = $urandom_range(3) != 0;
        default: begin
          if (tready_left > 0) tready_left--;
          else begin
            level = !level;
            if (level) tready_left = $urandom_range(40, 1);
            else if ($urandom_range(40) == 0) begin
              tready_left = $urandom_range(2000, 200);
              tready_stalls_long++;
            end else tready_left = $urandom_range(8, 1);
          end
        end
      endcase
      if (force_tready) level = forced_tready;
      tready <= level;
    end
  endtask

  task automatic start_flush(int t);
    flush_bits[t] <= 1'b1;
    flush_live[t]   = 1'b1;
    flush_start[t]  = cycle + 1;
    flush_stalls[t] = 0;
    resets_total++;
    if (out_active && int'(hold_dest) == t) begin
      if (!tready) resets_held++;
      if (out_beat > 0) resets_half++;
    end else if (expected[t].size() > 0 && element_complete[expected[t][0]] <= cycle) begin
      resets_idle++;
    end
    if (outstanding(t) == RobDepth) resets_full++;
  endtask

  task automatic drive_flush();
    for (int t = 0; t < NumTenants; t++) begin
      bit start;
      if (flush_live[t]) continue;
      start = flush_request[t];
      if (!start && reset_per_million > 0 && $urandom_range(999999) < reset_per_million) begin
        flush_request[t] = 1'b1;
        flush_timing[t]  = $urandom_range(2);
      end
      if (flush_request[t]) begin
        unique case (flush_timing[t])
          ResetHeld: start = out_active && int'(hold_dest) == t && !tready;
          ResetHalf: start = out_active && int'(hold_dest) == t && out_beat > 0;
          default:   start = 1'b1;
        endcase
        // a timed reset that finds no element of its tenant on the output goes ahead anyway
        if (!start && $urandom_range(3000) == 0) start = 1'b1;
      end
      if (start) begin
        flush_request[t] = 1'b0;
        issue_at_end[t]  = $urandom_range(1);
        start_flush(t);
      end
    end
  endtask

  task automatic drive_issue();
    if (issue_enable && $urandom_range(99) < issue_percent) begin
      int choices[$];
      for (int t = 0; t < NumTenants; t++) begin
        if (!flush_live[t] && outstanding(t) < RobDepth) begin
          choices.push_back(t);
        end
      end
      if (choices.size() > 0) begin
        int t;
        int beats;
        t = choices[$urandom_range(choices.size()-1)];
        beats = size_fixed > 0 ? size_fixed : $urandom_range(RobBeats, 1);
        void'(issue(t, beats, random_latency(), cycle + 1));
      end
    end
  endtask

  task automatic drive_engines();
    // the engines kill a tenant's contexts in the second cycle of its reset
    for (int t = 0; t < NumTenants; t++) begin
      if (flush_live[t] && cycle + 1 >= flush_start[t] + 2) kill_tenant(t);
    end
    for (int e = 0; e < NumEngines; e++) begin
      spt_result_beat_t beat;
      logic [5*32-1:0] junk;
      int id;
      if (port_active[e] < 0 && port_gap[e] == 0) begin
        longint best;
        int index;
        best  = Never;
        index = -1;
        for (int i = 0; i < port_pending[e].size(); i++) begin
          if (element_finish[port_pending[e][i]] <= cycle + 1 &&
              element_finish[port_pending[e][i]] < best) begin
            best  = element_finish[port_pending[e][i]];
            index = i;
          end
        end
        if (index >= 0) begin
          port_active[e] = port_pending[e][index];
          port_pending[e].delete(index);
          port_beat[e] = 0;
        end
      end
      if (port_gap[e] > 0) port_gap[e]--;
      id = port_active[e];
      if (id < 0 || port_gap[e] > 0) begin
        res_valid[e] <= 1'b0;
        junk = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        res[e] <= junk[$bits(spt_result_beat_t)-1:0];
        continue;
      end
      beat.tenant = spt_tenant_t'(element_tenant[id]);
      beat.rob = RobW'(element_rob[id]);
      beat.beat = 2'(port_beat[e]);
      beat.last = port_beat[e] == element_beats[id] - 1;
      beat.bytes = beat.last ? 5'(element_bytes_last[id]) : 5'd16;
      beat.tag = spt_tag_t'(element_tag[id]);
      beat.last_of_job = element_last_of_job[id];
      beat.exhausted = element_exhausted[id];
      beat.data = element_data[id][port_beat[e]];
      res_valid[e] <= 1'b1;
      res[e] <= beat;
      if (reset_end[element_tenant[id]] == cycle || global_reset_left == -1) first_cycle_beats++;
    end
  endtask

  // one clock: check the cycle that ended, then drive the next
  task automatic tick();
    if (!rst_n) begin
      flush_bits <= '0;
      if (tvalid || sent_valid || rob_free != '0 || elem_out != '0 || exhausted_out != '0) begin
        fail($sformatf(
             "output active during reset: TVALID %b, sent %b, reorder free %b, counts %b %b",
             tvalid,
             sent_valid,
             rob_free,
             elem_out,
             exhausted_out
             ));
      end
      clear_rule();
    end else begin
      started_now = -1;
      sample_engines();
      sample_output();
      sample_events();
      sample_flush();
      update_waiting();
      if (rule_on) check_rule();
      update_rule();
    end
    ready_before = tenant_ready;

    // global reset
    if (global_reset_left > 0) begin
      global_reset_left--;
      if (global_reset_left == 0) begin
        run_rst_n <= 1'b1;
        global_reset_left = -1;
        for (int t = 0; t < NumTenants; t++) settle_from[t] = cycle + 1;
        if (first_cycle_issue) void'(issue(1, 1, 0, cycle + 1));
      end
    end else if (global_reset_request) begin
      global_reset_request = 1'b0;
      global_resets++;
      run_rst_n  <= 1'b0;
      flush_bits <= '0;
      global_reset_left = global_reset_length;
      clear_all();
      for (int e = 0; e < NumEngines; e++) res_valid[e] <= 1'b0;
      drive_consumer();
      cycle++;
      return;
    end else begin
      run_rst_n <= 1'b1;
      if (global_reset_left == -1) global_reset_left = 0;
    end

    if (!rst_n && global_reset_left > 0) begin
      drive_consumer();
      cycle++;
      return;
    end

    // a one-cycle ready pulse followed by the tenant's reset
    if (pulse_pending) begin
      unique case (pulse_state)
        0: begin
          forced_ready = '0;
          forced_ready[pulse_tenant] = 1'b1;
          pulse_state = 1;
          if (pulse_late) begin
            start_flush(pulse_tenant);
            pulse_state = 2;
          end
        end
        2: begin
          forced_ready  = '0;
          pulse_pending = 1'b0;
          pulse_state   = 0;
        end
        1: begin
          forced_ready = '0;
          start_flush(pulse_tenant);
          pulse_pending = 1'b0;
          pulse_state   = 0;
        end
        default: pulse_pending = 1'b0;
      endcase
    end

    for (int t = 0; t < NumTenants; t++) begin
      if (issue_at_end[t] && reset_end[t] == cycle) begin
        issue_at_end[t] = 1'b0;
        void'(issue(t, 2, 0, cycle + 1));
      end
    end
    drive_flush();
    drive_issue();
    drive_engines();
    drive_consumer();
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  endtask

  bit tick_enable = 1'b0;

  always @(posedge clk) begin
    if (tick_enable) tick();
  end

  // the scenario code runs between the clock edges
  task automatic step();
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit drained();
    if (out_active || sent_queue_cycle.size() > 0) return 1'b0;
    for (int t = 0; t < NumTenants; t++) begin
      if (expected[t].size() > 0 || flushing(t) || outstanding(t) != 0) return 1'b0;
      if (elem_queue[t].size() > 0 || exhausted_queue[t].size() > 0) return 1'b0;
    end
    for (int e = 0; e < NumEngines; e++) begin
      if (port_active[e] >= 0 || port_pending[e].size() > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase, int limit);
    longint begin_cycle;
    issue_enable  = 1'b0;
    force_ready   = 1'b0;
    force_tready  = 1'b0;
    consumer_mode = ReadyAlways;
    tready_mode   = ReadyCoin;
    begin_cycle   = cycle;
    while (!drained() && cycle - begin_cycle < limit) step();
    if (!drained()) begin
      fail($sformatf("%s: not drained after %0d cycles", phase, limit));
      for (int t = 0; t < NumTenants; t++) begin
        $display("  tenant %0d: %0d waiting, %0d entries not freed, flush %0b", t,
                 expected[t].size(), outstanding(t), flushing(t));
      end
    end
    run(20);
  endtask

  task automatic defaults();
    issue_enable = 1'b1;
    issue_percent = 60;
    size_fixed = 0;
    latency_fixed = -1;
    latency_short = 1'b0;
    consumer_mode = ReadyRuns;
    tready_mode = ReadyRuns;
    force_ready = 1'b0;
    force_tready = 1'b0;
    reset_per_million = 0;
  endtask

  // wait until a tenant's head is complete and every other tenant is held off the output
  task automatic quiet_output(int t, int beats);
    force_ready = 1'b1;
    forced_ready = '0;
    force_tready = 1'b1;
    forced_tready = 1'b1;
    issue_enable = 1'b0;
    latency_fixed = 4;
    size_fixed = beats;
    void'(issue(t, beats, 4, cycle + 1));
    void'(issue(t, beats, 6, cycle + 1));
    while (out_active || expected[t].size() == 0 ||
           element_complete[expected[t][0]] > cycle - SettleCycles || cycle - last_end[t] < SettleCycles)
      step();
    run(SettleCycles);
  endtask

  // results that reach the egress in the first two cycles of a reset carry entry numbers that the
  // tenant reuses right after it
  task automatic stale_beats(int t);
    int lead;
    force_ready = 1'b1;
    forced_ready = '0;
    force_tready = 1'b1;
    forced_tready = 1'b1;
    issue_enable = 1'b0;
    lead = 20;
    for (int i = 0; i < 6; i++)
      void'(issue(t, i < 3 ? 1 : $urandom_range(RobBeats, 1), lead + i % 2, cycle + 1));
    run(lead - 1 + $urandom_range(2));
    flush_request[t] = 1'b1;
    flush_timing[t]  = ResetAny;
    issue_at_end[t]  = 1'b1;
    run(2);
    while (flush_live[t]) step();
    for (int i = 0; i < 6; i++)
      void'(issue(t, $urandom_range(RobBeats, 1), 40 + 30 * i, cycle + 1));
    forced_ready[t] = 1'b1;
    run(400);
    stale_cases++;
  endtask

  // reset of a tenant timed against its output
  task automatic directed_resets();
    for (int t = 0; t < NumTenants; t++) begin
      // first beat in the first cycle of the reset
      quiet_output(t, $urandom_range(RobBeats, 1));
      pulse_tenant = t;
      pulse_state = 0;
      pulse_late = 1'b0;
      pulse_pending = 1'b1;
      while (pulse_pending || flush_live[t]) step();
      run(30);

      // ready only in the first cycle of the reset, too late for a pick
      quiet_output(t, $urandom_range(RobBeats, 1));
      pulse_tenant = t;
      pulse_state = 0;
      pulse_late = 1'b1;
      pulse_pending = 1'b1;
      while (pulse_pending || flush_live[t]) step();
      pulse_late = 1'b0;
      run(30);

      // beats of the old entries taken in the first two cycles of the reset, then new entries
      stale_beats(t);

      // element held by TREADY
      quiet_output(t, 3);
      forced_tready   = 1'b0;
      forced_ready[t] = 1'b1;
      while (!(out_active && int'(hold_dest) == t)) step();
      run(5);
      flush_request[t] = 1'b1;
      flush_timing[t]  = ResetAny;
      run(2);
      issue_at_end[t] = 1'b1;
      forced_ready = '1;
      run(400);
      forced_tready = 1'b1;
      while (flush_live[t]) step();
      run(50);

      // element half sent
      quiet_output(t, 4);
      forced_tready   = 1'b1;
      forced_ready[t] = 1'b1;
      while (!(out_active && int'(hold_dest) == t && out_beat == 2)) step();
      forced_tready = 1'b0;
      flush_request[t] = 1'b1;
      flush_timing[t] = ResetAny;
      run(200);
      forced_tready = 1'b1;
      while (flush_live[t]) step();
      run(50);

      // complete elements waiting behind a low ready bit
      quiet_output(t, 2);
      flush_request[t] = 1'b1;
      flush_timing[t]  = ResetAny;
      run(3);
      while (flush_live[t]) step();
      defaults();
      drain("directed reset", 20000);
    end
  endtask

  // one tenant's 256 entries held behind an unfinished head while the others run
  task automatic rob_full(int t, bit reset_when_full);
    int hits_before;
    int others_before;
    defaults();
    issue_percent = 80;
    latency_fixed = -1;
    hits_before   = rob_full_hits;
    void'(issue(t, $urandom_range(RobBeats, 1), 9000, cycle + 1));
    others_before = 0;
    for (int u = 0; u < NumTenants; u++) if (u != t) others_before += started[u];
    while (outstanding(t) < RobDepth && cycle < WatchdogCycles) step();
    run(1500);
    if (rob_full_hits == hits_before) fail($sformatf("tenant %0d never held 256 entries", t));
    begin
      int others;
      others = 0;
      for (int u = 0; u < NumTenants; u++) if (u != t) others += started[u];
      if (others == others_before)
        fail("no other tenant was sent while one reorder buffer was full");
    end
    if (reset_when_full) begin
      flush_request[t] = 1'b1;
      flush_timing[t]  = ResetAny;
      run(3);
      while (flush_live[t]) step();
      issue_at_end[t] = 1'b0;
    end
    drain("reorder full", 40000);
  endtask

  // every tenant of the mask backlogged with complete elements and its ready bit high
  task automatic rotation(logic [NumTenants-1:0] mask, int beats, bit stall);
    int picks_before;
    int breaks_before;
    picks_before  = rule_picks;
    breaks_before = rule_breaks;
    defaults();
    issue_enable  = 1'b0;
    force_ready   = 1'b1;
    forced_ready  = '1;
    force_tready  = !stall;
    forced_tready = 1'b1;
    tready_mode   = ReadyCoin;
    for (int t = 0; t < NumTenants; t++) begin
      if (!mask[t]) continue;
      // 31 elements a tenant keep within the 128 contexts
      void'(issue(t, beats > 0 ? beats : $urandom_range(RobBeats, 1), 1000, cycle + 1));
      for (int i = 0; i < 30; i++) begin
        void'(issue(t, beats > 0 ? beats : $urandom_range(RobBeats, 1), 2 + i, cycle + 1));
      end
    end
    // the heads finish last, after the engines have delivered every other element
    for (int t = 0; t < NumTenants; t++) begin
      for (int i = 0; i < expected[t].size(); i++) begin
        while (element_complete[expected[t][i]] == Never) step();
      end
    end
    run(200);
    drain("rotation", 20000);
    $display(
        "rotation of tenants %b, %0s elements, TREADY %0s: %0d picks, %0d out of the pick rule",
        mask, beats > 0 ? $sformatf("%0d-beat", beats) : "mixed", stall ? "random" : "high",
        rule_picks - picks_before, rule_breaks - breaks_before);
  endtask

  // ready bits, TREADY and result times at random, with tenant resets
  task automatic rotation_mixed(int consumer, int size);
    int picks_before;
    int breaks_before;
    defaults();
    issue_percent = 45;
    latency_short = 1'b1;
    consumer_mode = consumer;
    tready_mode = ReadyCoin;
    size_fixed = size;
    reset_per_million = 300;
    picks_before = rule_picks;
    breaks_before = rule_breaks;
    run(12000);
    reset_per_million = 0;
    drain("rotation mixed", 40000);
    $display("mixed traffic, ready bits %0s, %0s elements: %0d picks, %0d out of the pick rule",
             consumer == ReadyCoin ? "random" : "in runs", size > 0 ? $sformatf("%0d-beat", size)
             : "mixed", rule_picks - picks_before, rule_breaks - breaks_before);
  endtask

  // one tenant alone, every element complete, the output never stalled
  task automatic rate(int beats);
    int t;
    t = 2;
    defaults();
    issue_enable  = 1'b0;
    force_ready   = 1'b1;
    forced_ready  = '1;
    force_tready  = 1'b1;
    forced_tready = 1'b1;
    void'(issue(t, beats, 300, cycle + 1));
    for (int i = 0; i < 60; i++) void'(issue(t, beats, 2 + i, cycle + 1));
    while (expected[t].size() > 0 && element_complete[expected[t][0]] == Never) step();
    perf_tenant = t;
    perf_previous = -1;
    perf_intervals = 0;
    perf_interval_sum = 0;
    perf_interval_max = 0;
    while (expected[t].size() > 0) step();
    run(10);
    perf_tenant = -1;
    $display("rate of %0d-beat elements: %0d intervals, mean %0.2f cycles, longest %0d", beats,
             perf_intervals, real'(perf_interval_sum) / real'(perf_intervals), perf_interval_max);
    if (perf_intervals < 55) fail("rate run saw too few elements");
    if (perf_interval_max > (beats == RobBeats ? 6 : 5)) begin
      fail($sformatf(
           "one tenant alone took %0d cycles between %0d-beat elements", perf_interval_max, beats));
    end
    drain("rate", 20000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    trace = $test$plusargs("trace_engines");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = Never;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;

    cycle = 0;
    errors = 0;
    element_count = 0;
    for (int t = 0; t < NumTenants; t++) begin
      tag_next[t] = 0;
      reset_end[t] = -1;
      flush_timing[t] = ResetAny;
      ready_left[t] = 0;
      ready_since[t] = 0;
    end
    for (int b = 0; b <= RobBeats; b++) sizes_sent[b] = 0;
    resets_total = 0;
    resets_held = 0;
    resets_half = 0;
    resets_first_beat = 0;
    resets_idle = 0;
    resets_full = 0;
    flush_beats_taken = 0;
    rob_full_hits = 0;
    rob_wraps = 0;
    global_resets = 0;
    first_cycle_beats = 0;
    pick_checks = 0;
    stale_cases = 0;
    contested_picks = 0;
    tready_stalls_long = 0;
    max_event_latency = 0;
    max_flush_cycles = 0;
    max_port_wait = 0;
    pulse_pending = 1'b0;
    pulse_state = 0;
    pulse_late = 1'b0;
    global_reset_request = 1'b0;
    global_reset_left = 0;
    first_cycle_issue = 1'b0;
    perf_tenant = -1;
    perf_previous = -1;
    rule_on = 1'b0;
    rule_picks = 0;
    rule_contested = 0;
    rule_breaks = 0;
    rule_missed = 0;
    rule_unasked = 0;
    rule_passed = 0;
    fastest_after_result = Never;
    for (int b = 0; b <= RobBeats; b++) fastest_pick_gap[b] = Never;
    started_now   = -1;
    started_beats = 1;
    clear_rule();
    ready_before = '0;
    tready_left  = 0;
    clear_all();
    defaults();
    issue_enable  = 1'b0;
    forced_ready  = '0;
    forced_tready = 1'b0;
    tick_enable   = 1'b1;

    run(10);
    boot_n = 1'b1;
    run(1);
    for (int t = 0; t < NumTenants; t++) settle_from[t] = cycle;

    // every pick against the output pick rule, run on its own
    if ($test$plusargs("rotation")) begin
      rule_on = 1'b1;
      for (int beats = 0; beats <= RobBeats; beats++) begin
        rotation(4'b1111, beats, 1'b0);
        rotation(4'b0101, beats, 1'b0);
        rotation(4'b1110, beats, 1'b1);
      end
      rotation_mixed(ReadyCoin, 0);
      rotation_mixed(ReadyRuns, 0);
      rotation_mixed(ReadyCoin, RobBeats);
      rotation_mixed(ReadyCoin, 1);
      $display(
          "picks checked against the pick rule %0d, with two or more candidates %0d, out of the rule %0d",
          rule_picks, rule_contested, rule_breaks);
      $display(
          "out of the rule: no pick %0d, a pick without a candidate %0d, another tenant picked %0d",
          rule_missed, rule_unasked, rule_passed);
      $display(
          "earliest pick after the last result beat %0d cycles, after a pick of 1 to 4 beats %0d %0d %0d %0d",
          fastest_after_result, fastest_pick_gap[1], fastest_pick_gap[2], fastest_pick_gap[3],
          fastest_pick_gap[4]);
      if (rule_picks == 0 || rule_contested == 0)
        fail("the pick rule was never checked with a choice to make");
      if (errors == 0) $display("PASS");
      else $display("FAIL %0d errors", errors);
      $finish;
    end

    // every tenant and size, random back pressure and stalls
    defaults();
    run(60000);
    drain("random", 60000);

    // random tenant resets in the traffic
    defaults();
    reset_per_million = 400;
    run(80000);
    reset_per_million = 0;
    drain("random resets", 80000);

    // short segments of every consumer, issue rate and latency mix
    for (int i = 0; i < 24; i++) begin
      automatic int sizes[3] = '{0, 1, RobBeats};
      automatic int rates[4] = '{3, 10, 25, 60};
      defaults();
      issue_percent = rates[$urandom_range(3)];
      consumer_mode = $urandom_range(2);
      tready_mode = $urandom_range(2);
      size_fixed = sizes[$urandom_range(2)];
      latency_short = $urandom_range(1);
      reset_per_million = $urandom_range(1) ? 0 : 300;
      if ($urandom_range(3) == 0) begin
        // a global reset, at times inside a tenant reset
        run($urandom_range(5000, 100));
        global_reset_length = $urandom_range(6, 1);
        first_cycle_issue = $urandom_range(1);
        global_reset_request = 1'b1;
        run(global_reset_length + 2);
        first_cycle_issue = 1'b0;
      end
      run(6000);
    end
    reset_per_million = 0;
    drain("mixed segments", 80000);

    directed_resets();

    rob_full(1, 1'b0);
    rob_full(3, 1'b1);

    // global resets in the traffic, each followed by a beat in the first cycle
    for (int i = 0; i < 4; i++) begin
      defaults();
      issue_percent = 80;
      run($urandom_range(6000, 2000));
      global_reset_length = $urandom_range(20, 1);
      first_cycle_issue = 1'b1;
      global_reset_request = 1'b1;
      run(global_reset_length + 2);
      first_cycle_issue = 1'b0;
      run(3000);
      drain("global reset", 60000);
    end

    for (int beats = 1; beats <= RobBeats; beats++) rate(beats);


    $display("elements %0d, sent by size 1:%0d 2:%0d 3:%0d 4:%0d, reorder wraps %0d",
             element_count, sizes_sent[1], sizes_sent[2], sizes_sent[3], sizes_sent[4], rob_wraps);
    $display(
        "tenant resets %0d: held %0d, half sent %0d, first beat in first cycle %0d, idle %0d, full %0d",
        resets_total, resets_held, resets_half, resets_first_beat, resets_idle, resets_full);
    $display("result beats taken during a reset %0d, longest reset %0d cycles", flush_beats_taken,
             max_flush_cycles);
    $display("resets with old results in their first two cycles %0d", stale_cases);
    $display("cycles with 256 entries held %0d, global resets %0d, beats in the first cycle %0d",
             rob_full_hits, global_resets, first_cycle_beats);
    $display("long TREADY stalls %0d, longest result wait %0d cycles, longest event latency %0d",
             tready_stalls_long, max_port_wait, max_event_latency);
    $display("picks checked for round robin %0d, with another tenant waiting %0d", pick_checks,
             contested_picks);
    if (sizes_sent[1] == 0 || sizes_sent[2] == 0 || sizes_sent[3] == 0 || sizes_sent[4] == 0 ||
        resets_held == 0 || resets_half == 0 || resets_first_beat == 0 || resets_idle == 0 ||
        resets_full == 0 || flush_beats_taken == 0 || rob_full_hits == 0 || rob_wraps == 0 ||
        global_resets == 0 || first_cycle_beats == 0 || tready_stalls_long == 0) begin
      fail("the traffic missed a scenario of the plan");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule

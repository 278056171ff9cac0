module tb_spt_engine;

  import spt_pkg::*;
  import spt_tse_pkg::*;

  import "DPI-C" function void tb_seed(int seed);
  import "DPI-C" function int tb_make_element(
    int  layers,
    int  qam_field,
    int  kind,
    real snr_db,
    int  list,
    int  sparse,
    int  budget,
    int  clip,
    int  threshold,
    int  tenant,
    int  rob,
    int  tag,
    int  index
  );
  import "DPI-C" function int tb_make_flagged(
    int  layers,
    int  qam_field,
    int  kind,
    real snr_db,
    int  list,
    int  sparse,
    int  budget,
    int  clip,
    int  threshold,
    int  tenant,
    int  rob,
    int  tag,
    int  index,
    int  apri_kind,
    real apri_mean
  );
  import "DPI-C" function int tb_rebudget(
    int handle,
    int budget
  );
  import "DPI-C" function int tb_word_count(int handle);
  import "DPI-C" function void tb_word(
    int handle,
    int word,
    output bit [SlotDataW-1:0] data
  );
  import "DPI-C" function int tb_bits(int handle);
  import "DPI-C" function int tb_llr(
    int handle,
    int bit_index
  );
  import "DPI-C" function int tb_exhausted(int handle);
  import "DPI-C" function int tb_nodes(int handle);
  import "DPI-C" function int tb_list_complete(int handle);
  import "DPI-C" function int tb_posterior_beyond_clip(
    int handle,
    int bit_index,
    int clip
  );

  localparam int unsigned LoadEngine = 0;
  localparam int unsigned TimeoutCycles = 4_000_000;
  localparam int KindRayleigh = 0;
  localparam int KindZero = 1;
  localparam int KindIdentical = 2;
  localparam int KindWeak = 3;
  localparam int BigBudget = 6000;
  localparam int ApriZero = 0;
  localparam int ApriUniform = 1;
  localparam int ApriSmall = 2;
  localparam int ApriExtreme = 3;
  localparam int ApriConsistent = 4;

  logic clk = 1'b0;
  // starts released and is asserted at time 0, so that the reset copies see its edge
  logic rst_n = 1'b1;
  spt_cfg_t cfg;
  logic load_valid;
  spt_load_beat_t load_beat;
  logic [NumTenants-1:0] credit;
  logic node_valid;
  spt_tenant_t node_tenant;
  logic free_valid;
  logic [ContextW-1:0] free_ctx;
  logic res_valid;
  spt_result_beat_t res;
  logic res_ready;
  logic [NumTenants-1:0] flush_done;

  always #1 clk = ~clk;

  spt_engine u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sync_rst_n              (rst_n),
      .cfg_i                   (cfg),
      .sto_eng_load_valid_i    (load_valid),
      .sto_eng_load_i          (load_beat),
      .sch_eng_credit_i        (credit),
      .eng_sch_node_valid_o    (node_valid),
      .eng_sch_node_tenant_o   (node_tenant),
      .eng_sch_ctx_free_valid_o(free_valid),
      .eng_sch_ctx_free_ctx_o  (free_ctx),
      .eng_egr_res_valid_o     (res_valid),
      .eng_egr_res_o           (res),
      .egr_eng_res_ready_i     (res_ready),
      .eng_csr_flush_done_o    (flush_done)
  );

  // scoreboard
  int unsigned errors = 0;
  int unsigned checked_elements = 0;
  int unsigned checked_bytes = 0;
  int unsigned exhausted_seen = 0;
  int unsigned flagged_elements = 0;
  int unsigned flagged_bytes = 0;
  int unsigned beyond_clip_bytes = 0;
  int unsigned inside_clip_bytes = 0;
  int pending[$];
  bit ctx_free[NumContexts];
  int ctx_handle[NumContexts];
  int ctx_nodes[NumContexts];
  int ctx_tenant[NumContexts];
  int rob_handle[256];
  int rob_ctx[256];
  int rob_next_beat[256];
  bit rob_live[256];
  bit rob_flushed[256];
  bit rob_flagged[256];
  int rob_clip[256];
  int unsigned rob_counter = 0;
  int unsigned outstanding = 0;
  int unsigned ready_percent = 100;
  int unsigned stall_period = 0;
  int unsigned stall_length = 0;
  int unsigned gap_percent = 0;
  int unsigned all_busy_cycles = 0;
  int unsigned all_busy_issues = 0;
  int unsigned search_cycles = 0;
  int unsigned search_issues = 0;
  int unsigned node_reports = 0;
  longint unsigned expected_total_nodes = 0;
  longint unsigned phase_cycles[8];
  int unsigned cycle = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR %0d: %s", cycle, text);
  endtask

  // free contexts and node counts seen at the ports
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (free_valid) begin
        if (ctx_free[free_ctx]) fail($sformatf("context %0d reported free twice", free_ctx));
        ctx_free[free_ctx] = 1'b1;
      end
      if (u_dut.u_tse.issue_valid) begin
        ctx_nodes[u_dut.u_tse.issue_ctx]++;
      end
      if (node_valid) node_reports++;
    end
  end

  // a context whose tenant flush reached the engine by its copy-done cycle must come back free
  bit [NumTenants-1:0] flush_seen_q;
  bit [NumTenants-1:0] flush_seen_qq;
  spt_ctx_phase_e phase_seen_q[NumContexts];
  int unsigned copy_flush_offsets[int];
  int unsigned copy_cycle[NumContexts];
  int unsigned flush_start_cycle[NumTenants];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumTenants; t++) begin
        if (cfg.tenant_flush[t] && !flush_seen_q[t]) flush_start_cycle[t] = cycle;
      end
      for (int c = 0; c < NumContexts; c++) begin
        spt_ctx_phase_e phase;
        phase = u_dut.u_tse.u_ctx.phase_q[c];
        if (phase_seen_q[c] == CtxCopy && phase != CtxCopy) begin
          copy_cycle[c] = cycle;
          if (phase != CtxFree && flush_seen_qq[ctx_tenant[c]]) begin
            fail($sformatf(
                 "context %0d left its copy for phase %0d with its tenant in flush", c, phase));
          end
        end
        phase_seen_q[c] = phase;
      end
      flush_seen_qq = flush_seen_q;
      flush_seen_q  = cfg.tenant_flush;
    end
  end

  // utilization while every context holds an element
  always @(posedge clk) begin
    if (rst_n) begin
      int held;
      int searching;
      held = 0;
      searching = 0;
      for (int c = 0; c < NumContexts; c++) begin
        if (u_dut.u_tse.u_ctx.phase_q[c] != CtxFree) held++;
        if (u_dut.u_tse.u_ctx.phase_q[c] == CtxSearch) searching++;
        phase_cycles[u_dut.u_tse.u_ctx.phase_q[c]]++;
      end
      if (held == NumContexts) begin
        all_busy_cycles++;
        if (u_dut.u_tse.issue_valid) all_busy_issues++;
      end
      if (searching >= 6) begin
        search_cycles++;
        if (u_dut.u_tse.issue_valid) search_issues++;
      end
    end
  end

  // result beats against the model
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      int handle;
      int bits;
      int first;
      int count;
      handle = rob_handle[res.rob];
      if (!rob_live[res.rob]) begin
        fail($sformatf("result beat for idle reorder entry %0d", res.rob));
      end else if (rob_flushed[res.rob]) begin
        fail($sformatf("result beat of a flushed element, entry %0d", res.rob));
      end else begin
        bits  = tb_bits(handle);
        first = 16 * rob_next_beat[res.rob];
        count = bits - first < 16 ? bits - first : 16;
        if (res.beat != 2'(rob_next_beat[res.rob])) begin
          fail($sformatf(
               "entry %0d beat %0d, expected %0d", res.rob, res.beat, rob_next_beat[res.rob]));
        end
        if (res.bytes != 5'(count)) begin
          fail($sformatf(
               "entry %0d beat %0d bytes %0d, expected %0d", res.rob, res.beat, res.bytes, count));
        end
        if (res.last != (first + 16 >= bits)) begin
          fail($sformatf("entry %0d beat %0d last flag %0b", res.rob, res.beat, res.last));
        end
        if (res.exhausted != 1'(tb_exhausted(handle))) begin
          fail($sformatf(
               "entry %0d handle %0d exhausted %0b, expected %0d",
               res.rob,
               handle,
               res.exhausted,
               tb_exhausted(
                   handle
               )
               ));
        end
        if (res.tenant != 2'(ctx_tenant[rob_ctx[res.rob]])) begin
          fail($sformatf("entry %0d tenant %0d", res.rob, res.tenant));
        end
        for (int i = 0; i < count; i++) begin
          int expected;
          expected = tb_llr(handle, first + i);
          checked_bytes++;
          if (rob_flagged[res.rob]) begin
            flagged_bytes++;
            if (tb_posterior_beyond_clip(handle, first + i, rob_clip[res.rob]) != 0) begin
              beyond_clip_bytes++;
            end
            if ($signed(
                    8'(expected)
                ) > -rob_clip[res.rob] && $signed(
                    8'(expected)
                ) < rob_clip[res.rob]) begin
              inside_clip_bytes++;
            end
          end
          if (res.data[8*i+:8] != 8'(expected)) begin
            fail($sformatf(
                 "handle %0d byte %0d: 0x%02x, expected 0x%02x",
                 handle,
                 first + i,
                 res.data[8*i+:8],
                 expected
                 ));
          end
        end
        rob_next_beat[res.rob]++;
        if (res.last) begin
          if (ctx_nodes[rob_ctx[res.rob]] != tb_nodes(handle)) begin
            fail($sformatf(
                 "handle %0d nodes %0d, expected %0d",
                 handle,
                 ctx_nodes[rob_ctx[res.rob]],
                 tb_nodes(
                     handle
                 )
                 ));
          end
          if (res.exhausted) exhausted_seen++;
          if (rob_flagged[res.rob]) flagged_elements++;
          expected_total_nodes += longint'(tb_nodes(handle));
          rob_live[res.rob] = 1'b0;
          checked_elements++;
          outstanding--;
        end
      end
    end
  end

  // load bus: elements into free contexts, with beats for other engines in between; the backend
  // decodes the engine field, so those beats reach this engine with valid low
  task automatic drive_idle();
    load_valid <= 1'b0;
    load_beat  <= '0;
    if ($urandom_range(99) < 10) begin
      load_beat.engine <= EngineW'(LoadEngine + 1);
      load_beat.ctx    <= ContextW'($urandom_range(NumContexts - 1));
      load_beat.beat   <= '0;
      load_beat.last   <= 1'b1;
      load_beat.data   <= {16{$urandom()}};
    end
    @(posedge clk);
  endtask

  // beat b of an element carries record words 2b and 2b + 1, the upper half zero past the last word
  function automatic bit [LoadDataW-1:0] beat_data(int handle, int beat);
    bit [SlotDataW-1:0] lower;
    bit [SlotDataW-1:0] upper;
    tb_word(handle, 2 * beat, lower);
    upper = '0;
    if (2 * beat + 1 < tb_word_count(handle)) tb_word(handle, 2 * beat + 1, upper);
    return {upper, lower};
  endfunction

  // an element's beats, then the cycle without a beat for this engine that the load bus leaves
  // before the next element for the same engine
  task automatic issue_element(int handle, int ctx);
    int beats;
    bit [LoadDataW-1:0] data;
    spt_load_hdr_t header;
    int unsigned rob;
    beats = (tb_word_count(handle) + 1) / 2;
    data = beat_data(handle, 0);
    header = data[$bits(spt_load_hdr_t)-1:0];
    rob = rob_counter % 256;
    rob_counter++;
    data[$bits(spt_load_hdr_t)-TenantW-$bits(spt_elem_id_t)-1-:RobW] = RobW'(rob);
    ctx_free[ctx] = 1'b0;
    ctx_handle[ctx] = handle;
    ctx_nodes[ctx] = 0;
    ctx_tenant[ctx] = int'(data[$bits(spt_load_hdr_t)-1-:TenantW]);
    rob_handle[rob] = handle;
    rob_ctx[rob] = ctx;
    rob_next_beat[rob] = 0;
    rob_live[rob] = 1'b1;
    rob_flushed[rob] = 1'b0;
    rob_flagged[rob] = header.job.apri;
    rob_clip[rob] = int'(header.job.clip);
    outstanding++;
    if (beats != int'(elem_load_beats(header.job.layers, header.job.apri))) begin
      fail($sformatf("handle %0d: %0d beats, the package gives another count", handle, beats));
    end
    for (int b = 0; b < beats; b++) begin
      if (b != 0) data = beat_data(handle, b);
      // the store cuts the beats of a tenant in reset
      if (cfg.tenant_flush[ctx_tenant[ctx]]) begin
        load_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      load_valid       <= 1'b1;
      load_beat.engine <= EngineW'(LoadEngine);
      load_beat.ctx    <= ContextW'(ctx);
      load_beat.beat   <= LoadBeatW'(b);
      load_beat.last   <= b == beats - 1;
      load_beat.data   <= data;
      @(posedge clk);
    end
    drive_idle();
  endtask

  // elements issued with the shortest gap between them once enough contexts are free
  task automatic run_burst(int handles[$]);
    int unsigned start;
    int free_list[$];
    start = cycle;
    forever begin
      free_list = {};
      for (int c = 0; c < NumContexts; c++) if (ctx_free[c]) free_list.push_back(c);
      if (free_list.size() >= handles.size() || cycle - start > TimeoutCycles) break;
      drive_idle();
    end
    if (free_list.size() < handles.size()) begin
      fail("burst: contexts never came free");
      return;
    end
    foreach (handles[i]) issue_element(handles[i], free_list[i]);
  endtask

  task automatic run_pending(string name);
    int unsigned start;
    int unsigned start_elements;
    start = cycle;
    start_elements = checked_elements;
    while (pending.size() != 0 || outstanding != 0) begin
      int free_list[$];
      free_list = {};
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_free[c]) free_list.push_back(c);
      end
      if (pending.size() != 0 && free_list.size() != 0 && $urandom_range(99) >= gap_percent) begin
        issue_element(pending.pop_front(), free_list[$urandom_range(free_list.size()-1)]);
      end else begin
        drive_idle();
      end
      if (cycle - start > TimeoutCycles) begin
        fail($sformatf("%s: timeout with %0d outstanding", name, outstanding));
        return;
      end
    end
    $display("scenario %-16s elements %4d cycles %8d", name, checked_elements - start_elements,
             cycle - start);
  endtask

  // credit flags of the scheduler, redrawn every few dozen cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      credit <= '0;
    end else if (cycle % 37 == 0) begin
      credit <= NumTenants'($urandom());
    end
  end

  // ready held low for the first stall_length cycles of every stall_period
  always @(posedge clk) begin
    res_ready <= $urandom_range(99) < ready_percent &&
        !(stall_period != 0 && cycle % stall_period < stall_length);
  end

  function automatic int random_qam_field(int layers, int fixed_qam);
    int field;
    field = 0;
    for (int l = 0; l < MaxLayers; l++) begin
      int qam;
      qam = fixed_qam >= 0 ? fixed_qam : $urandom_range(3);
      field |= qam << (2 * l);
    end
    return field;
  endfunction

  function automatic int make(int layers, int qam_field, int kind, real snr, int list, int sparse,
                              int budget, int clip = 64, int threshold = 8);
    return tb_make_element(
        layers,
        qam_field,
        kind,
        snr,
        list,
        sparse,
        budget,
        clip,
        threshold,
        $urandom_range(
            NumTenants - 1
        ),
        0,
        $urandom_range(
            255
        ),
        $urandom_range(
            65535)
    );
  endfunction

  function automatic int make_flagged(int layers, int qam_field, int kind, real snr, int list,
                                      int sparse, int budget, int clip, int threshold,
                                      int apri_kind, real apri_mean = 16.0);
    return tb_make_flagged(
        layers,
        qam_field,
        kind,
        snr,
        list,
        sparse,
        budget,
        clip,
        threshold,
        $urandom_range(
            NumTenants - 1
        ),
        0,
        $urandom_range(
            255
        ),
        $urandom_range(
            65535
        ),
        apri_kind,
        apri_mean
    );
  endfunction

  // a small or a large clip level, and an a-priori kind other than zero
  function automatic int random_clip();
    return $urandom_range(1) == 0 ? 1 + $urandom_range(7) : 100 + $urandom_range(27);
  endfunction

  function automatic int random_apri_kind();
    return 1 + $urandom_range(3);
  endfunction

  initial begin
    int seed;
    int handle;
    int unsigned throughput_nodes;
    int throughput_list;
    int throughput_sparse;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    tb_seed(seed);
    cfg        = '0;
    load_valid = 1'b0;
    load_beat  = '0;
    for (int c = 0; c < NumContexts; c++) ctx_free[c] = 1'b1;
    for (int r = 0; r < 256; r++) rob_live[r] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // four layers of qpsk, list only
    for (int i = 0; i < 40; i++)
    pending.push_back(make(4, random_qam_field(4, 0), KindRayleigh, 20.0, 4, 0, BigBudget));
    run_pending("qpsk4_list");

    // every qam and layer count, list only
    for (int i = 0; i < 120; i++) begin
      int layers;
      int qam;
      layers = 1 + $urandom_range(7);
      qam = $urandom_range(3);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, layers > 4 && qam == 3 ? 2 : qam
                        ),
                        KindRayleigh,
                        15.0 + $urandom_range(
                            15
                        ),
                        1 + $urandom_range(
                            15
                        ),
                        0,
                        BigBudget
                        ));
    end
    run_pending("qam_layers");

    // every ordered pair of layer counts on one engine at the shortest gap, then a third element,
    // so that a short element follows a long one while the long one's row copy still runs
    begin
      int unsigned start;
      int unsigned start_elements;
      start = cycle;
      start_elements = checked_elements;
      for (int first = 1; first <= MaxLayers; first++) begin
        for (int second = 1; second <= MaxLayers; second++) begin
          int burst [$];
          int counts[3];
          counts = '{first, second, 1 + $urandom_range(MaxLayers - 1)};
          burst  = {};
          for (int i = 0; i < 3; i++) begin
            burst.push_back(make(
                            counts[i],
                            random_qam_field(
                                counts[i], $urandom_range(1)
                            ),
                            KindRayleigh,
                            20.0,
                            1 + $urandom_range(
                                3
                            ),
                            0,
                            BigBudget
                            ));
          end
          run_burst(burst);
        end
      end
      while (outstanding != 0 && cycle - start < TimeoutCycles) drive_idle();
      if (outstanding != 0) fail("layer_pairs: elements lost");
      $display("scenario %-16s elements %4d cycles %8d", "layer_pairs",
               checked_elements - start_elements, cycle - start);
    end

    // mixed orders in one tree
    for (int i = 0; i < 60; i++) begin
      int layers;
      layers = 2 + $urandom_range(4);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, -1
                        ),
                        KindRayleigh,
                        10.0 + $urandom_range(
                            20
                        ),
                        1 + $urandom_range(
                            15
                        ),
                        0,
                        BigBudget
                        ));
    end
    run_pending("mixed_qam");

    // list of 16 and the radius rule at low snr and small clip levels
    for (int i = 0; i < 60; i++) begin
      int layers;
      layers = 2 + $urandom_range(2);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, $urandom_range(2)
                        ),
                        KindRayleigh,
                        real'($urandom_range(
                            12
                        )),
                        16,
                        0,
                        BigBudget,
                        1 + $urandom_range(
                            40
                        ),
                        $urandom_range(
                            20)
                        ));
    end
    run_pending("list16_radius");

    // repeated-tree search
    for (int i = 0; i < 120; i++) begin
      int layers;
      layers = 1 + $urandom_range(4);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, $urandom_range(layers > 3 ? 2 : 3)
                        ),
                        KindRayleigh,
                        real'($urandom_range(
                            25
                        )),
                        1 + $urandom_range(
                            15
                        ),
                        $urandom_range(
                            16
                        ),
                        BigBudget,
                        1 + $urandom_range(
                            126
                        ),
                        $urandom_range(
                            127)
                        ));
    end
    run_pending("rts");

    // list size and sparse-bit extremes
    for (int i = 0; i < 40; i++) begin
      int layers;
      int list;
      int sparse;
      layers = 1 + $urandom_range(3);
      list   = i % 2 == 0 ? 1 : 16;
      sparse = i % 4 < 2 ? 0 : 16;
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, $urandom_range(2)
                        ),
                        KindRayleigh,
                        real'($urandom_range(
                            20
                        )),
                        list,
                        sparse,
                        BigBudget,
                        64,
                        40
                        ));
    end
    run_pending("list_sparse_ends");

    // corner cases: all-zero vector, identical columns
    for (int i = 0; i < 40; i++) begin
      int layers;
      layers = 2 + $urandom_range(2);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, $urandom_range(3)
                        ),
                        i % 2 == 0 ? KindZero : KindIdentical,
                        15.0,
                        1 + $urandom_range(
                            15
                        ),
                        $urandom_range(
                            16
                        ),
                        BigBudget,
                        64,
                        32
                        ));
    end
    run_pending("corners");

    // weak layers, whose center lies past the largest symbol
    for (int i = 0; i < 40; i++) begin
      pending.push_back(make(2, random_qam_field(2, 1 + i % 2), KindWeak, 30.0, 16, 16, BigBudget));
    end
    run_pending("weak_layers");

    // budget cuts in the list phase and in constrained searches
    for (int i = 0; i < 120; i++) begin
      int layers;
      int full;
      int budget;
      layers = 1 + $urandom_range(4);
      handle = make(
          layers,
          random_qam_field(
              layers, $urandom_range(2)
          ),
          KindRayleigh,
          real'($urandom_range(
              20
          )),
          1 + $urandom_range(
              15
          ),
          $urandom_range(
              16
          ),
          BigBudget,
          64,
          64
      );
      full = tb_nodes(handle);
      budget = 2 * layers + $urandom_range(full > 2 * layers ? full - 2 * layers : 0);
      pending.push_back(tb_rebudget(handle, budget));
    end
    run_pending("budget_cuts");

    // deep trees under the budget, with back pressure on the results
    ready_percent = 40;
    gap_percent   = 20;
    for (int i = 0; i < 40; i++) begin
      int layers;
      layers = 5 + $urandom_range(3);
      pending.push_back(make(layers, random_qam_field(layers, -1), KindRayleigh, 20.0, 16, 16, 400
                        ));
    end
    run_pending("deep_backpressure");
    ready_percent = 100;
    gap_percent   = 0;

    // three-beat results held back long enough to fill the assembly buffer behind a waiting beat
    stall_period  = 160;
    stall_length  = 60;
    for (int i = 0; i < 32; i++) begin
      int layers;
      layers = 6 + $urandom_range(2);
      pending.push_back(make(
                        layers,
                        random_qam_field(
                            layers, 2 + $urandom_range(1)
                        ),
                        KindRayleigh,
                        25.0,
                        4,
                        4,
                        4 * layers
                        ));
    end
    run_pending("result_stalls");
    stall_period = 0;

    run_flagged();

    // throughput: four layers of 64-qam, 20 db, budget 128, contexts kept full
    all_busy_cycles = 0;
    all_busy_issues = 0;
    for (int p = 0; p < 8; p++) phase_cycles[p] = 0;
    search_cycles = 0;
    search_issues = 0;
    if (!$value$plusargs("throughput_list=%d", throughput_list)) throughput_list = 16;
    if (!$value$plusargs("throughput_sparse=%d", throughput_sparse)) throughput_sparse = 12;
    for (int i = 0; i < 200; i++) begin
      pending.push_back(
          make(
          4, random_qam_field(4, 2), KindRayleigh, 20.0, throughput_list, throughput_sparse, 128));
    end
    throughput_nodes = node_reports;
    run_pending("throughput");
    $display("throughput: mean %.1f nodes an element",
             real'(node_reports - throughput_nodes) / 200.0);
    $display(
        "utilization: %0d expansions in %0d cycles with all eight contexts held (%.3f a cycle)",
        all_busy_issues, all_busy_cycles, real'(all_busy_issues) / real'(all_busy_cycles));
    $display(
        "utilization: %0d expansions in %0d cycles with six or more contexts searching (%.3f a cycle)",
        search_issues, search_cycles, real'(search_issues) / real'(search_cycles));

    $display("context phases: free %0d load %0d copy %0d search %0d init %0d start %0d out %0d",
             phase_cycles[CtxFree], phase_cycles[CtxLoad], phase_cycles[CtxCopy],
             phase_cycles[CtxSearch], phase_cycles[CtxInit], phase_cycles[CtxStart],
             phase_cycles[CtxOut]);
    flagged_throughput(throughput_list, throughput_sparse);
    repeat (4) @(posedge clk);
    if (longint'(node_reports) != expected_total_nodes) begin
      fail($sformatf(
           "node reports %0d, the model's elements need %0d", node_reports, expected_total_nodes));
    end

    flush_test();
    copy_flush_test();
    repeat (20) @(posedge clk);
    $display("checked %0d elements, %0d bytes, %0d exhausted", checked_elements, checked_bytes,
             exhausted_seen);
    $display(
        "flagged: %0d elements, %0d bytes, %0d with the posterior past the clip, %0d inside the clip",
        flagged_elements, flagged_bytes, beyond_clip_bytes, inside_clip_bytes);
    if (beyond_clip_bytes == 0) fail("no flagged byte had its posterior past the clip level");
    if (inside_clip_bytes == 0) fail("no flagged byte fell inside the clip level");
    if (errors == 0 && checked_elements > 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  // elements of flagged jobs, checked like every other against the model
  task automatic run_flagged();
    int handle;
    int unsigned list_cuts;
    int unsigned search_cuts;

    // all-zero bytes, which must give the unflagged result
    for (int i = 0; i < 60; i++) begin
      int layers;
      layers = 1 + $urandom_range(3);
      pending.push_back(make_flagged(
                        layers,
                        random_qam_field(
                            layers, -1
                        ),
                        KindRayleigh,
                        real'($urandom_range(
                            25
                        )),
                        1 + $urandom_range(
                            15
                        ),
                        $urandom_range(
                            16
                        ),
                        BigBudget,
                        1 + $urandom_range(
                            126
                        ),
                        $urandom_range(
                            40
                        ),
                        ApriZero
                        ));
    end
    run_pending("apri_zero");

    // every qam order and layer count, list phase and a few constrained searches
    for (int i = 0; i < 120; i++) begin
      int layers;
      int qam;
      layers = 1 + $urandom_range(7);
      qam = $urandom_range(3);
      pending.push_back(make_flagged(
                        layers,
                        random_qam_field(
                            layers, layers > 4 && qam == 3 ? 2 : qam
                        ),
                        KindRayleigh,
                        10.0 + $urandom_range(
                            20
                        ),
                        1 + $urandom_range(
                            15
                        ),
                        layers > 4 ? $urandom_range(
                            4
                        ) : $urandom_range(
                            16
                        ),
                        BigBudget,
                        random_clip(),
                        $urandom_range(
                            40
                        ),
                        random_apri_kind()
                        ));
    end
    run_pending("apri_qam_layers");

    // repeated-tree search at low snr, with unflagged elements mixed in
    for (int i = 0; i < 200; i++) begin
      int layers;
      int qam_field;
      layers = 1 + $urandom_range(3);
      qam_field = random_qam_field(layers, $urandom_range(1) == 0 ? -1 : $urandom_range(3));
      if ($urandom_range(3) == 0) begin
        pending.push_back(make(
                          layers,
                          qam_field,
                          KindRayleigh,
                          real'($urandom_range(
                              20
                          )),
                          1 + $urandom_range(
                              15
                          ),
                          $urandom_range(
                              16
                          ),
                          BigBudget,
                          random_clip(),
                          $urandom_range(
                              127)
                          ));
      end else begin
        pending.push_back(make_flagged(
                          layers,
                          qam_field,
                          KindRayleigh,
                          real'($urandom_range(
                              20
                          )),
                          1 + $urandom_range(
                              15
                          ),
                          $urandom_range(
                              16
                          ),
                          BigBudget,
                          random_clip(),
                          $urandom_range(
                              127
                          ),
                          1 + $urandom_range(
                              3
                          ),
                          real'(2 + $urandom_range(
                              40))
                          ));
      end
    end
    run_pending("apri_rts");

    // budgets that run out in the list phase and in constrained searches
    list_cuts   = 0;
    search_cuts = 0;
    for (int i = 0; i < 120; i++) begin
      int layers;
      int full;
      int budget;
      layers = 1 + $urandom_range(3);
      handle = make_flagged(
          layers,
          random_qam_field(
              layers, $urandom_range(3)
          ),
          KindRayleigh,
          real'($urandom_range(
              15
          )),
          1 + $urandom_range(
              15
          ),
          1 + $urandom_range(
              15
          ),
          BigBudget,
          random_clip(),
          64,
          1 + $urandom_range(
              3
          ),
          16.0
      );
      full = tb_nodes(handle);
      budget = 2 * layers + $urandom_range(full > 2 * layers ? full - 2 * layers : 0);
      handle = tb_rebudget(handle, budget);
      if (tb_exhausted(handle) != 0) begin
        if (tb_list_complete(handle) != 0) search_cuts++;
        else list_cuts++;
      end
      pending.push_back(handle);
    end
    run_pending("apri_budget_cuts");
    $display("apri_budget_cuts: %0d cut in the list phase, %0d in a constrained search", list_cuts,
             search_cuts);
    if (list_cuts == 0 || search_cuts == 0) fail("flagged budget cuts missed a phase");

    // flagged and unflagged elements of every pair of layer counts at the shortest gap, so that a
    // short element's a-priori words arrive while a long element's row copy still runs; low snr and
    // a large clip keep the bytes short of the clip, so a byte taken from the wrong element shows
    begin
      int unsigned start;
      int unsigned start_elements;
      start = cycle;
      start_elements = checked_elements;
      for (int first = 1; first <= MaxLayers; first++) begin
        for (int second = 1; second <= MaxLayers; second++) begin
          int burst [$];
          int counts[3];
          counts = '{first, second, 1 + $urandom_range(MaxLayers - 1)};
          burst  = {};
          for (int i = 0; i < 3; i++) begin
            int qam_field;
            qam_field = random_qam_field(counts[i], $urandom_range(1));
            if (i != 0 && $urandom_range(3) == 0) begin
              burst.push_back(make(
                              counts[i],
                              qam_field,
                              KindRayleigh,
                              real'($urandom_range(
                                  6
                              )),
                              1 + $urandom_range(
                                  3
                              ),
                              $urandom_range(
                                  2
                              ),
                              1500,
                              120,
                              8
                              ));
            end else begin
              burst.push_back(make_flagged(
                              counts[i],
                              qam_field,
                              KindRayleigh,
                              real'($urandom_range(
                                  6
                              )),
                              1 + $urandom_range(
                                  3
                              ),
                              $urandom_range(
                                  2
                              ),
                              1500,
                              120,
                              8,
                              ApriUniform
                              ));
            end
          end
          run_burst(burst);
        end
      end
      while (outstanding != 0 && cycle - start < TimeoutCycles) drive_idle();
      if (outstanding != 0) fail("apri_layer_pairs: elements lost");
      $display("scenario %-16s elements %4d cycles %8d", "apri_layer_pairs",
               checked_elements - start_elements, cycle - start);
    end

    // corner cases with a-priori bytes: all-zero vector, identical columns
    for (int i = 0; i < 40; i++) begin
      int layers;
      layers = 2 + $urandom_range(2);
      pending.push_back(make_flagged(
                        layers,
                        random_qam_field(
                            layers, $urandom_range(3)
                        ),
                        i % 2 == 0 ? KindZero : KindIdentical,
                        15.0,
                        1 + $urandom_range(
                            15
                        ),
                        $urandom_range(
                            16
                        ),
                        BigBudget,
                        random_clip(),
                        32,
                        random_apri_kind()
                        ));
    end
    run_pending("apri_corners");
  endtask

  // the throughput condition with a-priori bytes of a decoder-like quality
  task automatic flagged_throughput(int list, int sparse);
    int unsigned start_nodes;
    all_busy_cycles = 0;
    all_busy_issues = 0;
    for (int i = 0; i < 200; i++) begin
      pending.push_back(make_flagged(
                        4,
                        random_qam_field(
                            4, 2
                        ),
                        KindRayleigh,
                        20.0,
                        list,
                        sparse,
                        128,
                        64,
                        8,
                        ApriConsistent,
                        8.0
                        ));
    end
    start_nodes = node_reports;
    run_pending("apri_throughput");
    $display("apri_throughput: mean %.1f nodes an element",
             real'(node_reports - start_nodes) / 200.0);
    $display(
        "apri_throughput: %0d expansions in %0d cycles with all eight contexts held (%.3f a cycle)",
        all_busy_issues, all_busy_cycles, real'(all_busy_issues) / real'(all_busy_cycles));
  endtask

  // tenant flush in mid-search: the tenant's contexts come back free and send nothing more
  task automatic flush_test();
    int flushed_tenant;
    int unsigned start;
    flushed_tenant = 1;
    for (int i = 0; i < NumContexts; i++) begin
      pending.push_back(tb_make_element(
                        4,
                        random_qam_field(
                            4, 2
                        ),
                        KindRayleigh,
                        10.0,
                        16,
                        16,
                        3000,
                        64,
                        64,
                        i % 2 == 0 ? flushed_tenant : 2,
                        0,
                        1,
                        i
                        ));
    end
    while (pending.size() != 0) begin
      int free_list[$];
      free_list = {};
      for (int c = 0; c < NumContexts; c++) if (ctx_free[c]) free_list.push_back(c);
      if (free_list.size() != 0) issue_element(pending.pop_front(), free_list[0]);
      else drive_idle();
    end
    repeat (200) drive_idle();
    cfg.tenant_flush[flushed_tenant] <= 1'b1;
    // the engine sees the flush a cycle late, so a result beat can still be taken in the first two
    // cycles of the flush
    repeat (2) @(posedge clk);
    for (int r = 0; r < 256; r++) begin
      if (rob_live[r] && ctx_tenant[rob_ctx[r]] == flushed_tenant) begin
        rob_flushed[r] = 1'b1;
        rob_live[r] = 1'b0;
        outstanding--;
      end
    end
    start = cycle;
    while (!flush_done[flushed_tenant] && cycle - start < 2048) drive_idle();
    if (!flush_done[flushed_tenant]) fail("flush done not reached");
    for (int c = 0; c < NumContexts; c++) begin
      if (u_dut.u_tse.u_ctx.phase_q[c] != CtxFree && u_dut.u_tse.u_ctx.hdr_q[c].tenant == TenantW'(flushed_tenant)) begin
        fail($sformatf("context %0d still held after flush", c));
      end
    end
    cfg.tenant_flush[flushed_tenant] <= 1'b0;
    start = cycle;
    while (outstanding != 0 && cycle - start < TimeoutCycles) drive_idle();
    if (outstanding != 0) fail("flush: elements of the other tenant lost");

    // flush while an element of the tenant is still on the load bus
    begin
      int handle;
      int ctx;
      int unsigned rob;
      handle = tb_make_element(
          8,
          random_qam_field(
              8, 2
          ),
          KindRayleigh,
          10.0,
          16,
          16,
          3000,
          64,
          64,
          flushed_tenant,
          0,
          2,
          0
      );
      ctx = 0;
      for (int c = NumContexts - 1; c >= 0; c--) if (ctx_free[c]) ctx = c;
      rob = rob_counter % 256;
      fork
        issue_element(handle, ctx);
        begin
          repeat (3) @(posedge clk);
          cfg.tenant_flush[flushed_tenant] <= 1'b1;
        end
      join
      rob_flushed[rob] = 1'b1;
      rob_live[rob] = 1'b0;
      outstanding--;
      load_valid <= 1'b0;
      start = cycle;
      while (!flush_done[flushed_tenant] && cycle - start < 2048) @(posedge clk);
      if (!flush_done[flushed_tenant]) fail("flush done not reached after a flush during a load");
      if (!ctx_free[ctx]) fail("context loading at the flush not reported free");
      cfg.tenant_flush[flushed_tenant] <= 1'b0;
      repeat (10) @(posedge clk);
    end
    $display("scenario %-16s done", "flush");
  endtask

  // tenant flush reaching the engine around the cycle a context's row copy ends
  task automatic copy_flush_test();
    int flushed_tenant;
    flushed_tenant = 3;
    copy_flush_offsets.delete();
    for (int delay = 0; delay < 8; delay++) begin
      int handle;
      int ctx;
      int unsigned rob;
      int unsigned start;
      int offset;
      handle = tb_make_element(
          8,
          random_qam_field(
              8, 2
          ),
          KindRayleigh,
          10.0,
          16,
          16,
          3000,
          64,
          64,
          flushed_tenant,
          0,
          3,
          delay
      );
      ctx = 0;
      for (int c = NumContexts - 1; c >= 0; c--) if (ctx_free[c]) ctx = c;
      rob = rob_counter % 256;
      copy_cycle[ctx] = 0;
      issue_element(handle, ctx);
      load_valid <= 1'b0;
      repeat (delay) @(posedge clk);
      cfg.tenant_flush[flushed_tenant] <= 1'b1;
      rob_flushed[rob] = 1'b1;
      rob_live[rob] = 1'b0;
      outstanding--;
      start = cycle;
      while (!flush_done[flushed_tenant] && cycle - start < 2048) @(posedge clk);
      if (!flush_done[flushed_tenant])
        fail($sformatf("copy flush %0d: flush done not reached", delay));
      if (!ctx_free[ctx] || u_dut.u_tse.u_ctx.phase_q[ctx] != CtxFree) begin
        fail($sformatf("copy flush %0d: context %0d not free at flush done", delay, ctx));
      end

      // kill cycle minus copy-done cycle, the kill being the second flush cycle
      offset = int'(flush_start_cycle[flushed_tenant] + 1) - int'(copy_cycle[ctx] - 1);
      copy_flush_offsets[offset] = 1;
      cfg.tenant_flush[flushed_tenant] <= 1'b0;
      repeat (10) @(posedge clk);
    end
    for (int offset = -1; offset <= 1; offset++) begin
      if (!copy_flush_offsets.exists(offset)) begin
        fail($sformatf("copy flush: no kill %0d cycles from a copy done", offset));
      end
    end
    $display("scenario %-16s done", "copy_flush");
  endtask

endmodule

module tb_spt_regs;
  import spt_pkg::*;

  import "DPI-C" function int spt_regs_count();
  import "DPI-C" function void spt_regs_entry(
    input  int index,
    output int address,
    output int reset_value,
    output int kind,
    output int mask
  );
  import "DPI-C" function int spt_regs_tenant_address(
    input int tenant,
    input int offset
  );
  import "DPI-C" function int spt_regs_counter_offset(input int index);
  import "DPI-C" function int spt_regs_offset(input int which);
  import "DPI-C" function int spt_regs_fault_code(input int index);
  import "DPI-C" function int spt_regs_field(
    input int which,
    input int value
  );

  localparam int KindReadOnly = 0;
  localparam int KindReadWrite = 1;
  localparam int KindFloorOne = 2;
  localparam int KindCounter = 3;
  localparam int KindFreeRunning = 4;
  localparam int NumCounters = 9;
  localparam int MinimumChecks = 400;
  localparam int TimeoutCycles = 200000;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // offsets asked of the header by index
  localparam int OffsetFaultLog = 0;
  localparam int OffsetFaultLogStatus = 1;
  localparam int OffsetLastDone = 2;
  localparam int OffsetLastFault = 3;
  localparam int OffsetQueue = 4;
  localparam int OffsetNextTag = 5;
  localparam int OffsetSubmit = 6;
  localparam int OffsetIrqStatus = 7;
  localparam int OffsetDoneCount = 8;
  localparam int OffsetBuild = 9;
  localparam int OffsetTenantRst = 10;
  localparam int OffsetTenantEn = 11;
  localparam int OffsetCtxHeld = 12;
  localparam int OffsetDescFlags = 13;

  // fields decoded by the header
  localparam int FieldLogValid = 0;
  localparam int FieldLogCode = 1;
  localparam int FieldLogTenant = 2;
  localparam int FieldLogTag = 3;
  localparam int FieldStatusCount = 4;
  localparam int FieldStatusLost = 5;
  localparam int FieldDoneValid = 6;
  localparam int FieldDoneFault = 7;
  localparam int FieldDoneTag = 8;
  localparam int FieldFaultValid = 9;
  localparam int FieldFaultCode = 10;
  localparam int FieldFaultTag = 11;
  localparam int FieldQueueCount = 12;
  localparam int FieldQueueFull = 13;
  localparam int FieldEngines = 14;
  localparam int FieldContexts = 15;
  localparam int FieldReduced = 16;
  localparam int FieldIrqDone = 17;
  localparam int FieldIrqFault = 18;
  localparam int FieldCtxHeld = 19;
  localparam int FieldFlagsApri = 20;

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b1;
  logic        [ AxilAddrW-1:0]                  awaddr = '0;
  logic                                          awvalid = 1'b0;
  logic                                          awready;
  logic        [ AxilDataW-1:0]                  wdata = '0;
  logic                                          wvalid = 1'b0;
  logic                                          wready;
  logic        [           1:0]                  bresp;
  logic                                          bvalid;
  logic                                          bready = 1'b0;
  logic        [ AxilAddrW-1:0]                  araddr = '0;
  logic                                          arvalid = 1'b0;
  logic                                          arready;
  logic        [ AxilDataW-1:0]                  rdata;
  logic        [           1:0]                  rresp;
  logic                                          rvalid;
  logic                                          rready = 1'b0;
  spt_cfg_t                                      cfg;
  logic                                          submit_valid;
  spt_tenant_t                                   submit_tenant;
  spt_desc_t                                     submit_desc;
  logic                                          submit_done = 1'b0;
  logic                                          submit_ok = 1'b0;
  logic        [NumTenants-1:0][       TagW-1:0] next_tag = '0;
  logic        [NumTenants-1:0][QueueCountW-1:0] queue_count = '0;
  logic                                          done_valid = 1'b0;
  spt_tenant_t                                   done_tenant = '0;
  spt_tag_t                                      done_tag = '0;
  spt_fault_e                                    done_fault = FaultNone;
  logic                                          fault_valid = 1'b0;
  spt_tenant_t                                   fault_tenant = '0;
  spt_tag_t                                      fault_tag = '0;
  spt_fault_e                                    fault_code = FaultNone;
  spt_elems_t  [NumTenants-1:0]                  elem_in = '0;
  logic        [NumTenants-1:0][            1:0] drop = '0;
  logic        [NumTenants-1:0]                  apri_in = '0;
  logic        [NumTenants-1:0]                  apri_drop = '0;
  logic        [NumTenants-1:0][            4:0] nodes = '0;
  logic        [NumTenants-1:0][  CtxQuotaW-1:0] ctx_held = '0;
  logic        [NumTenants-1:0]                  elem_out = '0;
  logic        [NumTenants-1:0]                  exhausted = '0;
  logic        [NumTenants-1:0]                  irq;
  logic                                          answer_ok = 1'b0;
  logic        [NumTenants-1:0]                  flush_done = '1;

  int                                            errors = 0;
  int                                            checks = 0;

  always #5 clk = ~clk;

  spt_csr u_csr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axil_awaddr_i         (awaddr),
      .s_axil_awvalid_i        (awvalid),
      .s_axil_awready_o        (awready),
      .s_axil_wdata_i          (wdata),
      .s_axil_wvalid_i         (wvalid),
      .s_axil_wready_o         (wready),
      .s_axil_bresp_o          (bresp),
      .s_axil_bvalid_o         (bvalid),
      .s_axil_bready_i         (bready),
      .s_axil_araddr_i         (araddr),
      .s_axil_arvalid_i        (arvalid),
      .s_axil_arready_o        (arready),
      .s_axil_rdata_o          (rdata),
      .s_axil_rresp_o          (rresp),
      .s_axil_rvalid_o         (rvalid),
      .s_axil_rready_i         (rready),
      .build_reduced_i         (1'b0),
      .csr_cfg_o               (cfg),
      .csr_desc_submit_valid_o (submit_valid),
      .csr_desc_submit_tenant_o(submit_tenant),
      .csr_desc_submit_desc_o  (submit_desc),
      .desc_csr_submit_done_i  (submit_done),
      .desc_csr_submit_ok_i    (submit_ok),
      .desc_csr_next_tag_i     (next_tag),
      .desc_csr_queue_count_i  (queue_count),
      .desc_csr_done_valid_i   (done_valid),
      .desc_csr_done_tenant_i  (done_tenant),
      .desc_csr_done_tag_i     (done_tag),
      .desc_csr_done_fault_i   (done_fault),
      .desc_csr_fault_valid_i  (fault_valid),
      .desc_csr_fault_tenant_i (fault_tenant),
      .desc_csr_fault_tag_i    (fault_tag),
      .desc_csr_fault_code_i   (fault_code),
      .ing_csr_elem_in_i       (elem_in),
      .ing_csr_drop_i          (drop),
      .ing_csr_apri_in_i       (apri_in),
      .ing_csr_apri_drop_i     (apri_drop),
      .sch_csr_nodes_i         (nodes),
      .sch_csr_ctx_held_i      (ctx_held),
      .egr_csr_elem_out_i      (elem_out),
      .egr_csr_exhausted_i     (exhausted),
      .flush_done_i            (flush_done),
      .irq_o                   (irq)
  );

  // descriptor queue stand-in, answers a submit three cycles after the request
  always @(posedge clk) begin
    if (submit_valid && !submit_done) begin
      repeat (3) @(posedge clk);
      submit_done <= 1'b1;
      submit_ok   <= answer_ok;
      @(posedge clk);
      submit_done <= 1'b0;
    end
  end

  task automatic check(string what, int got, int expected);
    checks++;
    if (got != expected) begin
      $display("mismatch %s: %0h against %0h", what, got, expected);
      errors++;
    end
  endtask

  task automatic axil_write(int address, int data, output logic [1:0] resp);
    bit aw_pending;
    bit w_pending;
    @(posedge clk);
    awaddr  <= AxilAddrW'(address);
    awvalid <= 1'b1;
    wdata   <= data;
    wvalid  <= 1'b1;
    aw_pending = 1'b1;
    w_pending  = 1'b1;
    while (aw_pending || w_pending) begin
      @(posedge clk);
      if (aw_pending && awready) begin
        aw_pending = 1'b0;
        awvalid <= 1'b0;
      end
      if (w_pending && wready) begin
        w_pending = 1'b0;
        wvalid <= 1'b0;
      end
    end
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(int address, output int data, output logic [1:0] resp);
    @(posedge clk);
    araddr  <= AxilAddrW'(address);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = int'(rdata);
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic read_expect(string what, int address, int expected);
    int data;
    logic [1:0] resp;
    axil_read(address, data, resp);
    check($sformatf("%s response", what), int'(resp), int'(RespOkay));
    check(what, data, expected);
  endtask

  task automatic write_expect(string what, int address, int data, logic [1:0] expected);
    logic [1:0] resp;
    axil_write(address, data, resp);
    check($sformatf("%s response", what), int'(resp), int'(expected));
  endtask

  task automatic pulse_counter(int tenant, int index);
    @(posedge clk);
    unique case (index)
      0: elem_in[tenant] <= spt_elems_t'(1);
      1: elem_out[tenant] <= 1'b1;
      2: nodes[tenant] <= 5'd1;
      3: exhausted[tenant] <= 1'b1;
      4: begin
        fault_valid  <= 1'b1;
        fault_tenant <= spt_tenant_t'(tenant);
        fault_code   <= FaultOverrun;
      end
      5: drop[tenant] <= 2'd1;
      7: apri_in[tenant] <= 1'b1;
      8: apri_drop[tenant] <= 1'b1;
      default: ;
    endcase
    @(posedge clk);
    apri_in     <= '0;
    apri_drop   <= '0;
    elem_in     <= '0;
    elem_out    <= '0;
    nodes       <= '0;
    exhausted   <= '0;
    fault_valid <= 1'b0;
    drop        <= '0;
    if (index == 6) begin
      answer_ok = 1'b0;
      write_expect("refused submit", spt_regs_tenant_address(tenant, spt_regs_offset(OffsetSubmit)),
                   0, RespSlverr);
    end
  endtask

  // reset values, write masks and read-only behaviour of every register in the header
  task automatic check_table();
    int address;
    int reset_value;
    int kind;
    int mask;
    int data;
    logic [1:0] resp;
    for (int index = 0; index < spt_regs_count(); index++) begin
      spt_regs_entry(index, address, reset_value, kind, mask);
      axil_read(address, data, resp);
      check($sformatf("response at %04h", address), int'(resp), int'(RespOkay));
      if (kind != KindFreeRunning) begin
        check($sformatf("reset value at %04h", address), data, reset_value);
      end
      unique case (kind)
        KindReadOnly: begin
          write_expect($sformatf("write at %04h", address), address, '1, RespOkay);
          read_expect($sformatf("read-only at %04h", address), address, reset_value);
        end
        KindReadWrite: begin
          write_expect($sformatf("write at %04h", address), address, '1, RespOkay);
          read_expect($sformatf("mask at %04h", address), address, mask);
          write_expect($sformatf("restore at %04h", address), address, reset_value, RespOkay);
        end
        KindFloorOne: begin
          write_expect($sformatf("write at %04h", address), address, '1, RespOkay);
          read_expect($sformatf("mask at %04h", address), address, mask);
          write_expect($sformatf("zero at %04h", address), address, 0, RespOkay);
          read_expect($sformatf("floor at %04h", address), address, 1);
          write_expect($sformatf("restore at %04h", address), address, reset_value, RespOkay);
        end
        KindCounter: begin
          write_expect($sformatf("clear at %04h", address), address, '1, RespOkay);
          read_expect($sformatf("cleared at %04h", address), address, 0);
        end
        KindFreeRunning: begin
          int later;
          axil_read(address, later, resp);
          check($sformatf("counting at %04h", address), int'(later > data), 1);
        end
        default: ;
      endcase
    end
  endtask

  // counter offsets against the events that drive them
  task automatic check_counters();
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      for (int index = 0; index < NumCounters; index++) begin
        pulse_counter(tenant, index);
        for (int other = 0; other < NumCounters; other++) begin
          read_expect($sformatf("counter %0d of tenant %0d after event %0d", other, tenant, index),
                      spt_regs_tenant_address(tenant, spt_regs_counter_offset(other)),
                      other == index ? 1 : 0);
        end
        write_expect("counter clear", spt_regs_tenant_address(tenant, spt_regs_counter_offset(index)
                     ), 0, RespOkay);
      end
    end

    // a full antenna buffer accepted in one cycle
    @(posedge clk);
    elem_in[NumTenants-1] <= spt_elems_t'(AntBufElems);
    @(posedge clk);
    elem_in <= '0;
    read_expect("elements accepted in one cycle", spt_regs_tenant_address(
                NumTenants - 1, spt_regs_counter_offset(0)), int'(AntBufElems));
    write_expect("counter clear", spt_regs_tenant_address(NumTenants - 1, spt_regs_counter_offset(0)
                 ), 0, RespOkay);
    repeat (NumTenants) begin
      int data;
      logic [1:0] resp;
      axil_read(spt_regs_offset(OffsetFaultLog), data, resp);
    end
  endtask

  // field layouts against the values driven into the block
  task automatic check_fields();
    int data;
    logic [1:0] resp;

    axil_read(spt_regs_offset(OffsetBuild), data, resp);
    check("engines", spt_regs_field(FieldEngines, data), int'(NumEngines));
    check("contexts", spt_regs_field(FieldContexts, data), int'(NumContexts));
    check("reduced", spt_regs_field(FieldReduced, data), 0);

    @(posedge clk);
    fault_valid  <= 1'b1;
    fault_tenant <= 2'd2;
    fault_tag    <= 8'h5A;
    fault_code   <= FaultLateLast;
    @(posedge clk);
    fault_valid <= 1'b0;
    axil_read(spt_regs_offset(OffsetFaultLogStatus), data, resp);
    check("log count", spt_regs_field(FieldStatusCount, data), 1);
    check("log lost", spt_regs_field(FieldStatusLost, data), 0);
    axil_read(spt_regs_offset(OffsetFaultLog), data, resp);
    check("log valid", spt_regs_field(FieldLogValid, data), 1);
    check("log code", spt_regs_field(FieldLogCode, data), int'(FaultLateLast));
    check("log tenant", spt_regs_field(FieldLogTenant, data), 2);
    check("log tag", spt_regs_field(FieldLogTag, data), 'h5A);
    check("log word", data, int'({1'b1, 3'd0, 4'(FaultLateLast), 6'd0, 2'd2, 8'd0, 8'h5A}));
    axil_read(spt_regs_tenant_address(2, spt_regs_offset(OffsetLastFault)), data, resp);
    check("last fault valid", spt_regs_field(FieldFaultValid, data), 1);
    check("last fault code", spt_regs_field(FieldFaultCode, data), int'(FaultLateLast));
    check("last fault tag", spt_regs_field(FieldFaultTag, data), 'h5A);
    axil_read(spt_regs_tenant_address(2, spt_regs_offset(OffsetIrqStatus)), data, resp);
    check("irq fault bit", spt_regs_field(FieldIrqFault, data), 1);
    check("irq done bit", spt_regs_field(FieldIrqDone, data), 0);

    // seventeen faults overflow the log
    for (int index = 0; index <= 16; index++) begin
      @(posedge clk);
      fault_valid  <= 1'b1;
      fault_tenant <= 2'd1;
      fault_tag    <= 8'(index);
      fault_code   <= FaultCut;
    end
    @(posedge clk);
    fault_valid <= 1'b0;
    axil_read(spt_regs_offset(OffsetFaultLogStatus), data, resp);
    check("full log count", spt_regs_field(FieldStatusCount, data), 16);
    check("full log lost", spt_regs_field(FieldStatusLost, data), 1);
    axil_read(spt_regs_offset(OffsetFaultLog), data, resp);
    check("oldest tag", spt_regs_field(FieldLogTag, data), 0);

    @(posedge clk);
    done_valid  <= 1'b1;
    done_tenant <= 2'd3;
    done_tag    <= 8'hC3;
    done_fault  <= FaultGroup;
    @(posedge clk);
    done_valid <= 1'b0;
    axil_read(spt_regs_tenant_address(3, spt_regs_offset(OffsetLastDone)), data, resp);
    check("last done valid", spt_regs_field(FieldDoneValid, data), 1);
    check("last done fault", spt_regs_field(FieldDoneFault, data), int'(FaultGroup));
    check("last done tag", spt_regs_field(FieldDoneTag, data), 'hC3);
    read_expect("done count", spt_regs_tenant_address(3, spt_regs_offset(OffsetDoneCount)), 1);
    axil_read(spt_regs_tenant_address(3, spt_regs_offset(OffsetIrqStatus)), data, resp);
    check("irq done bit", spt_regs_field(FieldIrqDone, data), 1);

    queue_count[1] <= QueueCountW'(QueueDepth);
    next_tag[1]    <= 8'hA7;
    axil_read(spt_regs_tenant_address(1, spt_regs_offset(OffsetQueue)), data, resp);
    check("queue count", spt_regs_field(FieldQueueCount, data), int'(QueueDepth));
    check("queue full", spt_regs_field(FieldQueueFull, data), 1);
    read_expect("next tag", spt_regs_tenant_address(1, spt_regs_offset(OffsetNextTag)), 'hA7);

    answer_ok = 1'b1;
    write_expect("accepted submit", spt_regs_tenant_address(0, spt_regs_offset(OffsetSubmit)), 0,
                 RespOkay);
  endtask

  task automatic pulse_events(int tenant, bit done, bit fault);
    @(posedge clk);
    done_valid   <= done;
    done_tenant  <= spt_tenant_t'(tenant);
    done_tag     <= '0;
    done_fault   <= FaultNone;
    fault_valid  <= fault;
    fault_tenant <= spt_tenant_t'(tenant);
    fault_tag    <= '0;
    fault_code   <= FaultCut;
    @(posedge clk);
    done_valid  <= 1'b0;
    fault_valid <= 1'b0;
  endtask

  // write 1 clears only that bit, write 0 leaves it
  task automatic check_irq_clear();
    int address;
    address = spt_regs_tenant_address(0, spt_regs_offset(OffsetIrqStatus));
    write_expect("irq start clear", address, 3, RespOkay);
    read_expect("irq cleared", address, 0);
    pulse_events(0, 1'b1, 1'b1);
    read_expect("irq both set", address, 3);
    write_expect("irq write zero", address, 0, RespOkay);
    read_expect("irq kept by zero", address, 3);
    write_expect("irq clear done", address, 1, RespOkay);
    read_expect("irq fault left", address, 2);
    pulse_events(0, 1'b1, 1'b0);
    write_expect("irq clear fault", address, 2, RespOkay);
    read_expect("irq done left", address, 1);
    write_expect("irq clear rest", address, 1, RespOkay);
    read_expect("irq empty", address, 0);
  endtask

  // reset in progress until every unit reports the tenant flushed
  task automatic check_tenant_reset();
    int status;
    int enable;
    status = spt_regs_tenant_address(1, spt_regs_offset(OffsetIrqStatus));
    enable = spt_regs_offset(OffsetTenantEn);
    write_expect("enable tenants", enable, 'hF, RespOkay);
    pulse_events(1, 1'b1, 1'b1);
    read_expect("irq before reset", status, 3);
    read_expect("no reset", spt_regs_offset(OffsetTenantRst), 0);

    flush_done[1] <= 1'b0;
    write_expect("start reset", spt_regs_offset(OffsetTenantRst), 'h2, RespOkay);
    repeat (3) begin
      read_expect("reset in progress", spt_regs_offset(OffsetTenantRst), 'h2);
      repeat (10) @(posedge clk);
    end
    flush_done[1] <= 1'b1;
    repeat (4) @(posedge clk);
    read_expect("reset ended", spt_regs_offset(OffsetTenantRst), 0);
    read_expect("irq after reset", status, 0);
    read_expect("enable after reset", enable, 'hD);

    write_expect("second reset", spt_regs_offset(OffsetTenantRst), 'h8, RespOkay);
    repeat (4) @(posedge clk);
    read_expect("second reset ended", spt_regs_offset(OffsetTenantRst), 0);
    read_expect("enable after second reset", enable, 'h5);
    write_expect("restore enable", enable, 0, RespOkay);
  endtask

  // context counts pass straight through and ignore writes
  task automatic check_context_count();
    int address;
    int expected;
    int data;
    logic [1:0] resp;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      ctx_held[tenant] <= CtxQuotaW'(TotalContexts - 37 * tenant);
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      address  = spt_regs_tenant_address(tenant, spt_regs_offset(OffsetCtxHeld));
      expected = TotalContexts - 37 * tenant;
      axil_read(address, data, resp);
      check($sformatf("context count response of tenant %0d", tenant), int'(resp), int'(RespOkay));
      check($sformatf("context count of tenant %0d", tenant), spt_regs_field(FieldCtxHeld, data),
            expected);
      check($sformatf("context count word of tenant %0d", tenant), data, expected);
      write_expect($sformatf("context count write of tenant %0d", tenant), address, '1, RespOkay);
      read_expect($sformatf("context count after a write of tenant %0d", tenant), address,
                  expected);
    end
  endtask

  // a read returns the count of the cycle after its address handshake
  task automatic check_context_read_cycle();
    int address;
    address = spt_regs_tenant_address(2, spt_regs_offset(OffsetCtxHeld));
    @(posedge clk);
    #1;
    araddr      = AxilAddrW'(address);
    arvalid     = 1'b1;
    ctx_held[2] = CtxQuotaW'(11);
    check("ARREADY in the handshake cycle", int'(arready), 1);
    @(posedge clk);
    #1;
    arvalid     = 1'b0;
    ctx_held[2] = CtxQuotaW'(22);
    @(posedge clk);
    #1;
    ctx_held[2] = CtxQuotaW'(33);
    rready      = 1'b1;
    while (!rvalid) begin
      @(posedge clk);
      #1;
    end
    check("count of the cycle after the handshake", int'(rdata), 22);
    @(posedge clk);
    #1;
    rready   = 1'b0;
    ctx_held = '0;
  endtask

  // the APRI flag is staged like the other fields and cleared by a tenant reset
  task automatic check_flags();
    int address;
    int data;
    logic [1:0] resp;
    spt_desc_t submitted;
    address = spt_regs_tenant_address(2, spt_regs_offset(OffsetDescFlags));
    write_expect("flag write", address, 'h3, RespOkay);
    axil_read(address, data, resp);
    check("flag field", spt_regs_field(FieldFlagsApri, data), 1);
    check("flag word", data, 1);
    write_expect("elements beside the flag", spt_regs_tenant_address(2, 0), 'h21, RespOkay);
    fork
      begin
        @(posedge clk iff submit_valid);
        submitted = submit_desc;
        check("submit tenant", int'(submit_tenant), 2);
      end
    join_none
    answer_ok = 1'b1;
    write_expect("flagged submit", spt_regs_tenant_address(2, spt_regs_offset(OffsetSubmit)), 0,
                 RespOkay);
    check("submitted flag", int'(submitted.apri), 1);
    check("submitted elements", int'(submitted.elems), 'h21);
    read_expect("flag kept after a submit", address, 1);
    read_expect("other page unflagged", spt_regs_tenant_address(1, spt_regs_offset(OffsetDescFlags)
                ), 0);

    write_expect("enable for the reset", spt_regs_offset(OffsetTenantEn), 'h4, RespOkay);
    write_expect("reset flagged tenant", spt_regs_offset(OffsetTenantRst), 'h4, RespOkay);
    repeat (4) @(posedge clk);
    read_expect("flag after a tenant reset", address, 0);
    write_expect("elements restore", spt_regs_tenant_address(2, 0), 0, RespOkay);
  endtask

  // fault codes of the header against the package
  task automatic check_fault_codes();
    spt_fault_e code;
    code = code.first();
    for (int index = 0; index <= int'(FaultFormat); index++) begin
      check($sformatf("fault code %s", code.name()), spt_regs_fault_code(index), int'(code));
      code = code.next();
    end
  endtask

  // addresses the header leaves out
  task automatic check_unmapped();
    int data;
    logic [1:0] resp;
    int unmapped[] = '{
        'h0024,
        'h002C,
        'h0080,
        'h0FFC,
        'h1048,
        'h104C,
        'h1074,
        'h4FFC,
        'h5000,
        'hF000
    };
    foreach (unmapped[index]) begin
      axil_read(unmapped[index], data, resp);
      check($sformatf("read response at %04h", unmapped[index]), int'(resp), int'(RespSlverr));
      check($sformatf("read data at %04h", unmapped[index]), data, 0);
      write_expect($sformatf("write at %04h", unmapped[index]), unmapped[index], '1, RespSlverr);
    end
  endtask

  initial begin
    #2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    check_table();
    check_counters();
    check_fields();
    check_irq_clear();
    check_tenant_reset();
    check_context_count();
    check_context_read_cycle();
    check_flags();
    check_fault_codes();
    check_unmapped();

    if (checks < MinimumChecks) begin
      $display("only %0d checks ran", checks);
      errors++;
    end
    $display("%0d registers, %0d checks, %0d mismatches", spt_regs_count(), checks, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("FAIL timeout");
    $finish;
  end

endmodule

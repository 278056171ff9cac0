`timescale 1ns / 1ps

module tb_netlist_replay;
  import spt_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam int unsigned CycleFields = 39;
  localparam int unsigned BeatFields = 5;
  localparam int unsigned ReportLimit = 20;

  typedef struct packed {
    logic [TenantW-1:0]  tenant;
    logic [OutUserW-1:0] user;
    logic [LlrKeepW-1:0] keep;
    logic                last;
    logic [LlrDataW-1:0] data;
  } beat_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b1;
  logic                            s_axil_awvalid = 1'b0;
  logic                            s_axil_awready;
  logic        [    AxilAddrW-1:0] s_axil_awaddr = '0;
  logic                            s_axil_wvalid = 1'b0;
  logic                            s_axil_wready;
  logic        [    AxilDataW-1:0] s_axil_wdata = '0;
  logic                            s_axil_bvalid;
  logic                            s_axil_bready = 1'b0;
  logic        [              1:0] s_axil_bresp;
  logic                            s_axil_arvalid = 1'b0;
  logic                            s_axil_arready;
  logic        [    AxilAddrW-1:0] s_axil_araddr = '0;
  logic                            s_axil_rvalid;
  logic                            s_axil_rready = 1'b0;
  logic        [    AxilDataW-1:0] s_axil_rdata;
  logic        [              1:0] s_axil_rresp;
  logic        [      FeDataW-1:0] s_axis_fe_tdata = '0;
  logic        [      InUserW-1:0] s_axis_fe_tuser = '0;
  logic                            s_axis_fe_tlast = 1'b0;
  logic                            s_axis_fe_tvalid = 1'b0;
  logic                            s_axis_fe_tready;
  logic        [   NumTenants-1:0] fe_tenant_ready;
  logic        [    ApriDataW-1:0] s_axis_apri_tdata = '0;
  logic        [    ApriKeepW-1:0] s_axis_apri_tkeep = '0;
  logic        [      InUserW-1:0] s_axis_apri_tuser = '0;
  logic                            s_axis_apri_tlast = 1'b0;
  logic                            s_axis_apri_tvalid = 1'b0;
  logic                            s_axis_apri_tready;
  logic        [   NumTenants-1:0] apri_tenant_ready;
  logic        [     LlrDataW-1:0] m_axis_llr_tdata;
  logic        [     LlrKeepW-1:0] m_axis_llr_tkeep;
  logic        [      TenantW-1:0] m_axis_llr_tdest;
  logic        [     OutUserW-1:0] m_axis_llr_tuser;
  logic                            m_axis_llr_tlast;
  logic                            m_axis_llr_tvalid;
  logic                            m_axis_llr_tready = 1'b0;
  logic        [   NumTenants-1:0] llr_tenant_ready = '0;
  logic        [   NumTenants-1:0] irq;

  // outputs of the RTL run
  logic                            rtl_awready;
  logic                            rtl_wready;
  logic                            rtl_bvalid;
  logic        [              1:0] rtl_bresp;
  logic                            rtl_arready;
  logic                            rtl_rvalid;
  logic        [    AxilDataW-1:0] rtl_rdata;
  logic        [              1:0] rtl_rresp;
  logic                            rtl_fe_tready;
  logic        [   NumTenants-1:0] rtl_fe_tenant_ready;
  logic                            rtl_apri_tready;
  logic        [   NumTenants-1:0] rtl_apri_tenant_ready;
  logic        [     LlrDataW-1:0] rtl_llr_tdata;
  logic        [     LlrKeepW-1:0] rtl_llr_tkeep;
  logic        [      TenantW-1:0] rtl_llr_tdest;
  logic        [     OutUserW-1:0] rtl_llr_tuser;
  logic                            rtl_llr_tlast;
  logic                            rtl_llr_tvalid;
  logic        [   NumTenants-1:0] rtl_irq;

  // Icarus has no queue of structs, so the beats are kept as plain vectors
  logic        [$bits(beat_t)-1:0] expected                  [         $];
  int unsigned                     next_beat                 [NumTenants];
  int unsigned                     cycle = 0;
  int unsigned                     mismatches = 0;
  int unsigned                     beats_checked = 0;
  int unsigned                     bad_lines = 0;

  spt_top_reduced u_top (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axis_fe_tdata   (s_axis_fe_tdata),
      .s_axis_fe_tuser   (s_axis_fe_tuser),
      .s_axis_fe_tlast   (s_axis_fe_tlast),
      .s_axis_fe_tvalid  (s_axis_fe_tvalid),
      .s_axis_fe_tready  (s_axis_fe_tready),
      .fe_tenant_ready   (fe_tenant_ready),
      .s_axis_apri_tdata (s_axis_apri_tdata),
      .s_axis_apri_tkeep (s_axis_apri_tkeep),
      .s_axis_apri_tuser (s_axis_apri_tuser),
      .s_axis_apri_tlast (s_axis_apri_tlast),
      .s_axis_apri_tvalid(s_axis_apri_tvalid),
      .s_axis_apri_tready(s_axis_apri_tready),
      .apri_tenant_ready (apri_tenant_ready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tdest  (m_axis_llr_tdest),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .llr_tenant_ready  (llr_tenant_ready),
      .irq               (irq)
  );

  always #(ClockPeriod / 2) clk = ~clk;

  function automatic void mismatch(input string message);
    mismatches++;
    if (mismatches <= ReportLimit) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // an unknown bit on the netlist side is a mismatch
  function automatic void compare(input string name, input logic [LlrDataW-1:0] netlist,
                                  input logic [LlrDataW-1:0] rtl);
    if (netlist !== rtl) mismatch($sformatf("%s netlist %0h RTL %0h", name, netlist, rtl));
  endfunction

  function automatic void compare_outputs();
    compare("s_axil_awready", s_axil_awready, rtl_awready);
    compare("s_axil_wready", s_axil_wready, rtl_wready);
    compare("s_axil_bvalid", s_axil_bvalid, rtl_bvalid);
    compare("s_axil_arready", s_axil_arready, rtl_arready);
    compare("s_axil_rvalid", s_axil_rvalid, rtl_rvalid);
    compare("s_axis_fe_tready", s_axis_fe_tready, rtl_fe_tready);
    compare("fe_tenant_ready", fe_tenant_ready, rtl_fe_tenant_ready);
    compare("s_axis_apri_tready", s_axis_apri_tready, rtl_apri_tready);
    compare("apri_tenant_ready", apri_tenant_ready, rtl_apri_tenant_ready);
    compare("m_axis_llr_tvalid", m_axis_llr_tvalid, rtl_llr_tvalid);
    compare("irq", irq, rtl_irq);

    // payload is defined only under its valid
    if (rtl_bvalid) compare("s_axil_bresp", s_axil_bresp, rtl_bresp);
    if (rtl_rvalid) begin
      compare("s_axil_rdata", s_axil_rdata, rtl_rdata);
      compare("s_axil_rresp", s_axil_rresp, rtl_rresp);
    end
    if (rtl_llr_tvalid) begin
      compare("m_axis_llr_tdata", m_axis_llr_tdata, rtl_llr_tdata);
      compare("m_axis_llr_tkeep", m_axis_llr_tkeep, rtl_llr_tkeep);
      compare("m_axis_llr_tdest", m_axis_llr_tdest, rtl_llr_tdest);
      compare("m_axis_llr_tuser", m_axis_llr_tuser, rtl_llr_tuser);
      compare("m_axis_llr_tlast", m_axis_llr_tlast, rtl_llr_tlast);
    end
  endfunction

  function automatic logic [TenantW-1:0] beat_tenant(input int unsigned index);
    beat_t beat;
    beat = expected[index];
    return beat.tenant;
  endfunction

  // a beat taken from the netlist against the next model beat of its tenant
  function automatic void compare_beat();
    int unsigned index;
    beat_t want;
    logic [LlrKeepW-1:0] keep;
    logic [LlrDataW-1:0] byte_mask;
    if ($isunknown(m_axis_llr_tdest)) begin
      mismatch("beat taken with an unknown TDEST");
      return;
    end
    index = next_beat[m_axis_llr_tdest];
    while (index < expected.size() && beat_tenant(index) != m_axis_llr_tdest) index++;
    if (index >= expected.size()) begin
      mismatch($sformatf("tenant %0d beat not predicted by the model", m_axis_llr_tdest));
      next_beat[m_axis_llr_tdest] = index;
      return;
    end
    want = expected[index];
    next_beat[m_axis_llr_tdest] = index + 1;
    beats_checked++;
    keep = want.keep;
    for (int unsigned bit_index = 0; bit_index < LlrDataW; bit_index++) begin
      byte_mask[bit_index] = keep[bit_index/8];
    end
    if (m_axis_llr_tuser !== want.user || m_axis_llr_tkeep !== want.keep ||
        m_axis_llr_tlast !== want.last || (m_axis_llr_tdata & byte_mask) !== want.data) begin
      mismatch($sformatf(
               "tenant %0d beat %0d: netlist user %h keep %h last %b data %h, model %h %h %b %h",
               m_axis_llr_tdest,
               index,
               m_axis_llr_tuser,
               m_axis_llr_tkeep,
               m_axis_llr_tlast,
               m_axis_llr_tdata,
               want.user,
               want.keep,
               want.last,
               want.data
               ));
    end
  endfunction

  task automatic read_beats(input string path);
    int    file;
    string line;
    beat_t beat;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL cannot open %s", path);
      bad_lines++;
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      if ($sscanf(
              line, "b %h %h %h %h %h", beat.tenant, beat.user, beat.keep, beat.last, beat.data
          ) != BeatFields) begin
        $display("FAIL unparsed line in %s: %s", path, line);
        bad_lines++;
      end else begin
        expected.push_back(beat);
      end
    end
    $fclose(file);
  endtask

  initial begin
    string cycles_path;
    string beats_path;
    string line;
    int    file;
    int    fields;
    int    unused;
    bit    was_reset;
    if (!$value$plusargs(
            "cycles=%s", cycles_path
        ) || !$value$plusargs(
            "beats=%s", beats_path
        )) begin
      $display("FAIL netlist replay: +cycles=FILE and +beats=FILE are needed");
      $finish;
    end
    unused    = 0;
    was_reset = 1'b0;
    read_beats(beats_path);
    foreach (next_beat[tenant]) next_beat[tenant] = 0;
    file = $fopen(cycles_path, "r");
    if (file == 0) begin
      $display("FAIL cannot open %s", cycles_path);
      bad_lines++;
    end

    // the harness starts with rst_n high and clk low, then asserts the reset
    #(ClockPeriod / 20);
    while (file != 0 && $fgets(
        line, file
    ) != 0) begin
      fields = $sscanf(
          line,
          "c %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          rst_n,
          s_axil_awvalid,
          s_axil_awaddr,
          s_axil_wvalid,
          s_axil_wdata,
          s_axil_bready,
          s_axil_arvalid,
          s_axil_araddr,
          s_axil_rready,
          s_axis_fe_tdata,
          s_axis_fe_tuser,
          s_axis_fe_tlast,
          s_axis_fe_tvalid,
          s_axis_apri_tdata,
          s_axis_apri_tkeep,
          s_axis_apri_tuser,
          s_axis_apri_tlast,
          s_axis_apri_tvalid,
          m_axis_llr_tready,
          llr_tenant_ready,
          rtl_awready,
          rtl_wready,
          rtl_bvalid,
          rtl_bresp,
          rtl_arready,
          rtl_rvalid,
          rtl_rdata,
          rtl_rresp,
          rtl_fe_tready,
          rtl_fe_tenant_ready,
          rtl_apri_tready,
          rtl_apri_tenant_ready,
          rtl_llr_tdata,
          rtl_llr_tkeep,
          rtl_llr_tdest,
          rtl_llr_tuser,
          rtl_llr_tlast,
          rtl_llr_tvalid,
          rtl_irq
      );
      if (fields != CycleFields) begin
        $display("FAIL unparsed line %0d in %s: %s", cycle + 1, cycles_path, line);
        bad_lines++;
        break;
      end

      // Outputs are not compared in the first cycle of a reset, as in the harness, because the
      // RTL starts from random values and the synchronously reset flops clear only at its edge.
      #(ClockPeriod / 4);
      if (rst_n || was_reset) begin
        compare_outputs();
        if (m_axis_llr_tvalid === 1'b1 && m_axis_llr_tready) compare_beat();
      end
      was_reset = !rst_n;
      cycle++;
      if (mismatches >= ReportLimit) begin
        $display("FAIL replay stopped after %0d mismatches", mismatches);
        break;
      end
      @(negedge clk);
    end
    if (file != 0) $fclose(file);

    foreach (next_beat[tenant]) begin
      for (int unsigned index = next_beat[tenant]; index < expected.size(); index++) begin
        if (beat_tenant(index) == tenant) unused++;
      end
    end
    if (unused != 0) mismatch($sformatf("%0d model beats never sent by the netlist", unused));

    if (bad_lines == 0 && mismatches == 0 && cycle > 0 && beats_checked > 0) begin
      $display(
          "PASS netlist replay: %0d cycles, every output as in the RTL, %0d beats as in the model",
          cycle, beats_checked);
    end else begin
      $display("FAIL netlist replay: %0d mismatches, %0d bad lines, %0d cycles, %0d beats checked",
               mismatches, bad_lines, cycle, beats_checked);
    end
    $finish;
  end

endmodule

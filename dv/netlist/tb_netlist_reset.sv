`timescale 1ns / 1ps

module tb_netlist_reset;
  import spt_pkg::*;

  localparam real ClockPeriod = 2.604;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 256;
  localparam int unsigned ReadLimit = 64;
  localparam logic [AxilDataW-1:0] IdValue = 32'h5350_544D;
  localparam int unsigned ControlW = 8 + 3 * NumTenants;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic        [ AxilAddrW-1:0] s_axil_awaddr;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic        [ AxilDataW-1:0] s_axil_wdata;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic        [           1:0] s_axil_bresp;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic        [ AxilAddrW-1:0] s_axil_araddr;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;
  logic        [ AxilDataW-1:0] s_axil_rdata;
  logic        [           1:0] s_axil_rresp;
  logic        [   FeDataW-1:0] s_axis_fe_tdata;
  logic        [   InUserW-1:0] s_axis_fe_tuser;
  logic                         s_axis_fe_tlast;
  logic                         s_axis_fe_tvalid;
  logic                         s_axis_fe_tready;
  logic        [NumTenants-1:0] fe_tenant_ready;
  logic        [ ApriDataW-1:0] s_axis_apri_tdata;
  logic        [ ApriKeepW-1:0] s_axis_apri_tkeep;
  logic        [   InUserW-1:0] s_axis_apri_tuser;
  logic                         s_axis_apri_tlast;
  logic                         s_axis_apri_tvalid;
  logic                         s_axis_apri_tready;
  logic        [NumTenants-1:0] apri_tenant_ready;
  logic        [  LlrDataW-1:0] m_axis_llr_tdata;
  logic        [  LlrKeepW-1:0] m_axis_llr_tkeep;
  logic        [   TenantW-1:0] m_axis_llr_tdest;
  logic        [  OutUserW-1:0] m_axis_llr_tuser;
  logic                         m_axis_llr_tlast;
  logic                         m_axis_llr_tvalid;
  logic                         m_axis_llr_tready;
  logic        [NumTenants-1:0] llr_tenant_ready;
  logic        [NumTenants-1:0] irq;

  logic        [  ControlW-1:0] control;
  int unsigned                  errors = 0;
  int unsigned                  checked = 0;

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

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_fe_tready,
    fe_tenant_ready,
    s_axis_apri_tready,
    apri_tenant_ready,
    m_axis_llr_tvalid,
    irq
  };

  // Response and stream fields are payload, defined only while their valid is high. Each one
  // is tested alone because Icarus reports a concatenation of known vectors as unknown.
  function automatic bit payload_unknown();
    bit axil_unknown;
    bit llr_unknown;
    axil_unknown = (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) ||
        (s_axil_rvalid === 1'b1 && ($isunknown(s_axil_rdata) || $isunknown(s_axil_rresp)));
    llr_unknown = $isunknown(m_axis_llr_tdata) || $isunknown(m_axis_llr_tkeep);
    llr_unknown = llr_unknown || $isunknown(m_axis_llr_tdest) || $isunknown(m_axis_llr_tuser);
    llr_unknown = llr_unknown || $isunknown(m_axis_llr_tlast);
    return axil_unknown || (m_axis_llr_tvalid === 1'b1 && llr_unknown);
  endfunction

  task automatic check_control(input string phase, input bit expect_low);
    checked++;
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) $display("FAIL %s: control outputs %b at %0t", phase, control, $time);
    end else if (expect_low && control != '0) begin
      errors++;
      if (errors <= 10)
        $display("FAIL %s: control outputs %b not low at %0t", phase, control, $time);
    end else if (payload_unknown()) begin
      errors++;
      if (errors <= 10) $display("FAIL %s: unknown payload under a valid at %0t", phase, $time);
    end
  endtask

  initial begin
    // inputs idle, data inputs unknown
    rst_n              = 1'bx;
    s_axil_awvalid     = 1'b0;
    s_axil_awaddr      = 'x;
    s_axil_wvalid      = 1'b0;
    s_axil_wdata       = 'x;
    s_axil_bready      = 1'b1;
    s_axil_arvalid     = 1'b0;
    s_axil_araddr      = 'x;
    s_axil_rready      = 1'b1;
    s_axis_fe_tdata    = 'x;
    s_axis_fe_tuser    = 'x;
    s_axis_fe_tlast    = 1'bx;
    s_axis_fe_tvalid   = 1'b0;
    s_axis_apri_tdata  = 'x;
    s_axis_apri_tkeep  = 'x;
    s_axis_apri_tuser  = 'x;
    s_axis_apri_tlast  = 1'bx;
    s_axis_apri_tvalid = 1'b0;
    m_axis_llr_tready  = 1'b1;
    llr_tenant_ready   = '1;

    repeat (4) @(posedge clk);
    rst_n = 1'b0;
    #(ClockPeriod / 4);
    check_control("reset asserted", 1'b1);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_control("in reset", 1'b1);
    end

    // released on a falling edge, so the synchronizer sees it at the next rising edge
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check_control("after reset", 1'b0);
    end

    // one register read shows the netlist answers
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b1;
    for (int unsigned cycle = 0; cycle < ReadLimit && s_axil_arready !== 1'b1; cycle++) begin
      @(negedge clk);
      check_control("read address", 1'b0);
    end
    @(posedge clk);
    #(ClockPeriod / 4);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    for (int unsigned cycle = 0; cycle < ReadLimit && !s_axil_rvalid; cycle++) begin
      @(negedge clk);
      check_control("read data", 1'b0);
    end
    if (s_axil_rvalid !== 1'b1) begin
      errors++;
      $display("FAIL no read response within %0d cycles", ReadLimit);
    end else if (s_axil_rdata !== IdValue || s_axil_rresp !== 2'b00) begin
      errors++;
      $display("FAIL ID read %h response %b, expected %h OKAY", s_axil_rdata, s_axil_rresp,
               IdValue);
    end

    if (errors == 0 && checked > CheckCycles + ResetCycles) begin
      $display("PASS netlist reset from X: %0d cycles checked, every control output known",
               checked);
    end else begin
      $display("FAIL netlist reset from X: %0d errors in %0d cycles", errors, checked);
    end
    $finish;
  end

endmodule

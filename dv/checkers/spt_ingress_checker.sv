module spt_ingress_checker
  import spt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the enables, flushes and a few close fields are checked here
    input spt_cfg_t                     cfg_i,
    input logic                         s_axis_ant_tready_o,
    input logic                         s_axis_chan_tready_o,
    input logic                         s_axis_fe_tready_o,
    input logic        [NumTenants-1:0] ant_tenant_ready_o,
    input logic        [NumTenants-1:0] chan_tenant_ready_o,
    input logic        [NumTenants-1:0] fe_tenant_ready_o,
    input logic                         s_axis_apri_tready_o,
    input logic        [NumTenants-1:0] apri_tenant_ready_o,
    input logic        [NumTenants-1:0] ing_apri_release_o,
    input logic                         ing_desc_rd_req_o,
    input spt_tenant_t                  ing_desc_rd_tenant_o,
    input spt_tag_t                     ing_desc_rd_tag_o,
    input logic                         desc_ing_rd_gnt_i,
    input logic                         ing_desc_close_valid_o,
    input spt_close_t                   ing_desc_close_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NumTenants-1:0] ing_csr_flush_done_o
);

  // a job read is held until granted
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_rd_req_o && !desc_ing_rd_gnt_i |=> ing_desc_rd_req_o &&
      $stable(
      ing_desc_rd_tenant_o
  ) && $stable(
      ing_desc_rd_tag_o
  ));

  // the a-priori stream is never stalled out of reset
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_apri_tready_o);

  // ready bits and closes stay quiet for a disabled or flushed tenant
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n)
        (cfg_i.tenant_flush[t] || !cfg_i.tenant_en[t]) |->
        !ant_tenant_ready_o[t] && !chan_tenant_ready_o[t] && !fe_tenant_ready_o[t] &&
        !apri_tenant_ready_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_apri_release_o[t] |-> !cfg_i.tenant_flush[t]);
    assert property (@(posedge clk) disable iff (!rst_n) ing_csr_flush_done_o[t] |-> $past(
        cfg_i.tenant_flush[t]
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_close_valid_o |-> !cfg_i.tenant_flush[ing_desc_close_o.tenant] &&
      ing_desc_close_o.fault inside {FaultNone, FaultEarlyLast, FaultLateLast, FaultOverrun,
                                     FaultCut, FaultFormat});

endmodule

bind spt_ingress spt_ingress_checker u_spt_ingress_checker (.*);

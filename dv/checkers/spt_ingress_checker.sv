module spt_ingress_checker
  import spt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the enables, flushes and a few close fields are checked here
    input spt_cfg_t                          cfg_i,
    input logic        [   InUserW-1:0]      s_axis_ant_tuser_i,
    input logic                              s_axis_ant_tvalid_i,
    input logic        [   InUserW-1:0]      s_axis_chan_tuser_i,
    input logic                              s_axis_chan_tvalid_i,
    input logic        [   InUserW-1:0]      s_axis_fe_tuser_i,
    input logic                              s_axis_fe_tvalid_i,
    input logic        [   InUserW-1:0]      s_axis_apri_tuser_i,
    input logic                              s_axis_apri_tvalid_i,
    input logic        [NumTenants-1:0]      ing_apri_release_o,
    input logic                              ing_desc_rd_req_o,
    input spt_tenant_t                       ing_desc_rd_tenant_o,
    input spt_tag_t                          ing_desc_rd_tag_o,
    input logic                              desc_ing_rd_gnt_i,
    input logic                              ing_desc_close_valid_o,
    input spt_close_t                        ing_desc_close_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NumTenants-1:0][1:0] ing_csr_drop_o,
    input logic        [NumTenants-1:0]      ing_csr_apri_drop_o,
    input logic        [NumTenants-1:0]      ing_csr_flush_done_o
);

  // beats of a disabled or flushed tenant, judged in their arrival cycle; every TREADY is high out
  // of reset, and the other build's TVALID is tied low
  function automatic logic shut_beat(logic valid, logic [InUserW-1:0] user, spt_cfg_t cfg,
                                     int unsigned tenant);
    return valid && user[InUserW-1:TagW] == spt_tenant_t'(tenant) &&
        (!cfg.tenant_en[tenant] || cfg.tenant_flush[tenant]);
  endfunction

  logic [NumTenants-1:0][2:0] shut_drop;
  logic [NumTenants-1:0]      shut_apri_drop;

  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      shut_apri_drop[t] = shut_beat(s_axis_apri_tvalid_i, s_axis_apri_tuser_i, cfg_i, t);
      shut_drop[t] = 3'(shut_beat(s_axis_ant_tvalid_i, s_axis_ant_tuser_i, cfg_i, t)) +
          3'(shut_beat(s_axis_chan_tvalid_i, s_axis_chan_tuser_i, cfg_i, t)) +
          3'(shut_beat(s_axis_fe_tvalid_i, s_axis_fe_tuser_i, cfg_i, t)) + 3'(shut_apri_drop[t]);
    end
  end

  // a job read is held until granted
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_rd_req_o && !desc_ing_rd_gnt_i |=> ing_desc_rd_req_o &&
      $stable(
      ing_desc_rd_tenant_o
  ) && $stable(
      ing_desc_rd_tag_o
  ));

  // releases and flush completion of each tenant
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_apri_release_o[t] |-> !cfg_i.tenant_flush[t]);
    assert property (@(posedge clk) disable iff (!rst_n) ing_csr_flush_done_o[t] |-> $past(
        cfg_i.tenant_flush[t]
    ));

    // such a beat reaches DROPPED in the cycle after its arrival on every stream, as the rule of
    // the reset's end needs
    assert property (@(posedge clk) disable iff (!rst_n) 3'(ing_csr_drop_o[t]) >= $past(
        shut_drop[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        shut_apri_drop[t]
    ) |-> ing_csr_apri_drop_o[t]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_close_valid_o |-> !cfg_i.tenant_flush[ing_desc_close_o.tenant] &&
      ing_desc_close_o.fault inside {FaultNone, FaultEarlyLast, FaultLateLast, FaultOverrun,
                                     FaultCut, FaultFormat});

endmodule

bind spt_ingress spt_ingress_checker u_spt_ingress_checker (.*);

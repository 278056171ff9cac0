module spt_ingress_done_checker
  import spt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the tenant field of TUSER and the enables and flushes are read
    input logic     [   InUserW-1:0] s_axis_fe_tuser_i,
    input spt_cfg_t                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                      s_axis_fe_tvalid_i,
    input logic     [NumTenants-1:0] fe_room_o,
    input logic     [NumTenants-1:0] ing_fe_record_done_o
);

  // the directed record test aims a close at the record-done cycle and counts its hits here
  import "DPI-C" function void spt_fe_record_done(
    input int tenant,
    input bit beat,
    input bit ready
  );

  spt_tenant_t beat_tenant;

  assign beat_tenant = s_axis_fe_tuser_i[InUserW-1-:TenantW];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NumTenants; t++) begin
        if (ing_fe_record_done_o[t]) begin
          spt_fe_record_done(t, s_axis_fe_tvalid_i && beat_tenant == spt_tenant_t'(t),
                             fe_room_o[t] && cfg_i.tenant_en[t] && !cfg_i.tenant_flush[t]);
        end
      end
    end
  end

endmodule

bind spt_ingress spt_ingress_done_checker u_spt_ingress_done_checker (.*);

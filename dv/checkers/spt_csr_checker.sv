module spt_csr_checker
  import spt_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      s_axil_awvalid_i,
    input logic                                      s_axil_awready_o,
    input logic                                      s_axil_wvalid_i,
    input logic                                      s_axil_wready_o,
    input logic        [           1:0]              s_axil_bresp_o,
    input logic                                      s_axil_bvalid_o,
    input logic                                      s_axil_bready_i,
    input logic                                      s_axil_arvalid_i,
    input logic                                      s_axil_arready_o,
    input logic        [ AxilDataW-1:0]              s_axil_rdata_o,
    input logic        [           1:0]              s_axil_rresp_o,
    input logic                                      s_axil_rvalid_o,
    input logic                                      s_axil_rready_i,
    input logic                                      csr_desc_submit_valid_o,
    input spt_tenant_t                               csr_desc_submit_tenant_o,
    input spt_desc_t                                 csr_desc_submit_desc_o,
    input logic                                      desc_csr_submit_done_i,
    input logic        [NumTenants-1:0]              flush_done_i,
    input logic                                      aw_held_q,
    input logic                                      w_held_q,
    input logic                                      ar_held_q,
    input logic        [NumTenants-1:0]              flush_q,
    input logic        [NumTenants-1:0]              flush_seen_q,
    input logic        [NumTenants-1:0]              csr_rot_flush_o,
    input logic        [NumTenants-1:0]              tenant_en_q,
    input logic        [NumTenants-1:0][WeightW-1:0] weight_q,
    input logic        [NumTenants-1:0][  ClipW-1:0] clip_q,
    input logic        [  QuantumW-1:0]              quantum_q,
    input logic        [           4:0]              fault_log_count_q,
    input logic                                      fault_log_lost_q,
    input logic        [  CounterW-1:0]              cycles_q
);

  localparam logic [1:0] RespSlverr = 2'b10;

  // the rotation's copy of the flush
  a_rot_flush_copy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rot_flush_o == flush_q);

  // response channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid_o && !s_axil_rready_i |=>
      s_axil_rvalid_o && $stable(
      s_axil_rresp_o
  ) && $stable(
      s_axil_rdata_o
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid_o && s_axil_rvalid_o));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid_o && s_axil_rresp_o == RespSlverr |-> s_axil_rdata_o == '0);

  // one access at a time, a pending write goes first
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awready_o || s_axil_wready_o || s_axil_arready_o |->
      !s_axil_bvalid_o && !s_axil_rvalid_o && !csr_desc_submit_valid_o && !ar_held_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid_i && s_axil_arready_o |->
      !s_axil_awvalid_i && !s_axil_wvalid_i && !aw_held_q && !w_held_q);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awready_o |-> !aw_held_q);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wready_o |-> !w_held_q);

  // submit request held until answered
  logic                         submit_held_q;
  logic        [NumTenants-1:0] submit_flush_prev_q;
  spt_tenant_t                  submit_tenant_prev_q;
  spt_desc_t                    submit_desc_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      submit_held_q <= 1'b0;
    end else begin
      submit_held_q <= csr_desc_submit_valid_o && !desc_csr_submit_done_i;
    end
  end

  always_ff @(posedge clk) begin
    submit_flush_prev_q  <= flush_q;
    submit_tenant_prev_q <= csr_desc_submit_tenant_o;
    submit_desc_prev_q   <= csr_desc_submit_desc_o;
  end

  // the staging registers of a tenant whose reset ends under a refused submit may change
  assert property (@(posedge clk) disable iff (!rst_n)
      submit_held_q |-> csr_desc_submit_valid_o &&
      csr_desc_submit_tenant_o == submit_tenant_prev_q &&
      (csr_desc_submit_desc_o == submit_desc_prev_q || flush_q[submit_tenant_prev_q] ||
       submit_flush_prev_q[submit_tenant_prev_q]));
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_desc_submit_valid_o && desc_csr_submit_done_i |=> !csr_desc_submit_valid_o);

  // tenant reset ends only on done, and leaves the tenant disabled at reset values
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        flush_q[t]
    ) |-> $past(
        flush_done_i[t]
    ) && $past(
        flush_seen_q[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        flush_q[t]
    ) |-> !tenant_en_q[t] && weight_q[t] == WeightW'(1) && clip_q[t] == ClipW'(64));
    assert property (@(posedge clk) disable iff (!rst_n) $rose(flush_q[t]) |=> flush_q[t]);
  end

  // registers with a floor of one
  assert property (@(posedge clk) disable iff (!rst_n) quantum_q != '0);
  for (genvar t = 0; t < NumTenants; t++) begin : gen_floor
    assert property (@(posedge clk) disable iff (!rst_n) weight_q[t] != '0 && clip_q[t] != '0);
  end

  // fault log
  assert property (@(posedge clk) disable iff (!rst_n) fault_log_count_q <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n) fault_log_lost_q |=> fault_log_lost_q);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> cycles_q == $past(
      cycles_q
  ) + 1'b1);

endmodule

bind spt_csr spt_csr_checker u_spt_csr_checker (.*);

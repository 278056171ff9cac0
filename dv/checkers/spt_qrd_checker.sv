module spt_qrd_checker
  import spt_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input spt_cfg_t                        cfg_i,
    input logic                            qrd_ing_chan_rd_en_o,
    input spt_tenant_t                     qrd_ing_chan_rd_tenant_o,
    input logic           [NumTenants-1:0] qrd_ing_matrix_pop_o,
    input logic                            qrd_desc_rd_req_o,
    input spt_tenant_t                     qrd_desc_rd_tenant_o,
    input spt_tag_t                        qrd_desc_rd_tag_o,
    input logic                            desc_qrd_rd_gnt_i,
    input logic                            qrd_rot_q_wr_en_o,
    input spt_tenant_t                     qrd_rot_q_wr_tenant_o,
    input logic           [    LayerW-1:0] qrd_rot_q_wr_col_o,
    input logic                            qrd_rot_q_commit_o,
    input spt_tenant_t                     qrd_rot_q_commit_tenant_o,
    input spt_qbuf_meta_t                  qrd_rot_q_commit_meta_o,
    input logic                            qrd_sto_slot_wr_en_o,
    input spt_tenant_t                     qrd_sto_slot_wr_tenant_o,
    input logic           [           3:0] qrd_sto_slot_wr_beat_o,
    input logic                            qrd_sto_slot_commit_o,
    input spt_tenant_t                     qrd_sto_slot_commit_tenant_o,
    input spt_slot_meta_t                  qrd_sto_slot_commit_meta_o,
    input logic           [NumTenants-1:0] sto_slot_avail_i,
    input logic           [NumTenants-1:0] qrd_csr_flush_done_o,
    input logic                            comp_active_q,
    input logic                            comp_start,
    input spt_tenant_t                     comp_tenant_q,
    input logic                            comp_buf_q,
    input logic                            load_buf_q,
    input logic                            load_busy,
    input spt_tenant_t                     load_tenant,
    input logic                            lvl_in_valid,
    input logic                            sqrt_start,
    input logic                            sqrt_root_valid,
    input logic                            dot_valid
);

  // job reads hold until granted
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_desc_rd_req_o && !desc_qrd_rd_gnt_i && !cfg_i.tenant_flush[qrd_desc_rd_tenant_o] |=>
      qrd_desc_rd_req_o && $stable(
      qrd_desc_rd_tenant_o
  ) && $stable(
      qrd_desc_rd_tag_o
  ));

  // channel reads come from the load stage of that tenant
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_ing_chan_rd_en_o |-> load_busy && qrd_ing_chan_rd_tenant_o == load_tenant);

  // a matrix leaves the ingress exactly when its group starts
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(qrd_ing_matrix_pop_o));
  assert property (@(posedge clk) disable iff (!rst_n) (qrd_ing_matrix_pop_o != '0) == comp_start);
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_start |-> !comp_active_q && sto_slot_avail_i[load_tenant] &&
      !cfg_i.tenant_flush[load_tenant]);

  // the loading and the factored matrix never share a buffer
  assert property (@(posedge clk) disable iff (!rst_n) comp_active_q |-> comp_buf_q != load_buf_q);

  // writes and commits belong to the group being factored
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_wr_en_o |-> comp_active_q && qrd_rot_q_wr_tenant_o == comp_tenant_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_sto_slot_wr_en_o |-> comp_active_q && qrd_sto_slot_wr_tenant_o == comp_tenant_q);
  assert property (@(posedge clk) disable iff (!rst_n) qrd_rot_q_commit_o == qrd_sto_slot_commit_o);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_commit_o |-> comp_active_q && qrd_rot_q_commit_tenant_o == comp_tenant_q &&
      qrd_sto_slot_commit_tenant_o == comp_tenant_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_commit_o |-> qrd_rot_q_commit_meta_o.tag == qrd_sto_slot_commit_meta_o.tag &&
      qrd_rot_q_commit_meta_o.layers == qrd_sto_slot_commit_meta_o.layers &&
      qrd_rot_q_commit_meta_o.layers >= 4'd1 && qrd_rot_q_commit_meta_o.layers <= 4'd8);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_wr_en_o |-> 4'(qrd_rot_q_wr_col_o) < 4'd8);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_sto_slot_wr_en_o |-> qrd_sto_slot_wr_beat_o < 4'd11);

  // nothing is written or committed for a tenant in reset
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_wr_en_o |-> !cfg_i.tenant_flush[qrd_rot_q_wr_tenant_o]);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_sto_slot_wr_en_o |-> !cfg_i.tenant_flush[qrd_sto_slot_wr_tenant_o]);
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_rot_q_commit_o |-> !cfg_i.tenant_flush[qrd_rot_q_commit_tenant_o]);
  for (genvar t = 0; t < NumTenants; t++) begin : gen_flush
    assert property (@(posedge clk) disable iff (!rst_n) qrd_csr_flush_done_o[t] |-> $past(
        cfg_i.tenant_flush[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        qrd_csr_flush_done_o[t] |-> !(load_busy && load_tenant == TenantW'(t)));
  end

  // one level-constant entry a cycle and one square root at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(sqrt_root_valid && dot_valid));
  assert property (@(posedge clk) disable iff (!rst_n) lvl_in_valid |-> comp_active_q);
  assert property (@(posedge clk) disable iff (!rst_n) sqrt_start |-> comp_active_q || comp_start);

endmodule

bind spt_qrd spt_qrd_checker u_spt_qrd_checker (.*);

module spt_core_cover
  import spt_pkg::*;
  import spt_tse_pkg::*;
#(
    parameter int unsigned EngineCount = NumEngines
) (
    input logic                                          clk,
    input logic                                          rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the enables and flushes are read
    input spt_cfg_t                                      cfg,
    // verilator lint_on UNUSEDSIGNAL
    input spt_tenant_t                                   submit_tenant,
    input logic        [NumTenants-1:0][QueueCountW-1:0] queue_count,
    input logic                                          fault_valid,
    input spt_fault_e                                    fault_code,
    input logic                                          llr_tvalid,
    input logic                                          llr_tready,
    input logic                                          llr_tlast,
    input logic        [NumTenants-1:0]                  llr_tenant_ready
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // element header on the load bus
  logic                            header_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the sizes and orders are read, not the constants
  spt_load_hdr_t                   header;
  // verilator lint_on UNUSEDSIGNAL
  logic          [LayerCountW-1:0] layers;
  logic          [            3:0] qam_present;
  logic                            layers_small;
  logic                            qam_mixed;

  assign header_valid = u_backend.sto_eng_load_valid && u_backend.sto_eng_load.beat == '0;
  assign header = spt_load_hdr_t'(u_backend.sto_eng_load.data[$bits(spt_load_hdr_t)-1:0]);
  assign layers = header.job.layers;
  assign layers_small = layers <= LayerCountW'(4);

  always_comb begin
    qam_present = '0;
    for (int layer = 0; layer < MaxLayers; layer++) begin
      if (LayerCountW'(layer) < layers) qam_present[header.job.qam[layer]] = 1'b1;
    end
    qam_mixed = $countones(qam_present) > 1;
  end

  // qam order per layer count class
  c_qpsk_small :
  cover property (header_valid && layers_small && qam_present[QamQpsk]);
  c_qam16_small :
  cover property (header_valid && layers_small && qam_present[Qam16]);
  c_qam64_small :
  cover property (header_valid && layers_small && qam_present[Qam64]);
  c_qam256_small :
  cover property (header_valid && layers_small && qam_present[Qam256]);
  c_qpsk_large :
  cover property (header_valid && !layers_small && qam_present[QamQpsk]);
  c_qam16_large :
  cover property (header_valid && !layers_small && qam_present[Qam16]);
  c_qam64_large :
  cover property (header_valid && !layers_small && qam_present[Qam64]);
  c_qam256_large :
  cover property (header_valid && !layers_small && qam_present[Qam256]);
  c_qam_mixed :
  cover property (header_valid && qam_mixed);

  // tree and search sizes
  c_layers_1 :
  cover property (header_valid && layers == LayerCountW'(1));
  c_layers_8 :
  cover property (header_valid && layers == LayerCountW'(8));
  c_list_1 :
  cover property (header_valid && header.job.list == ListCountW'(1));
  c_list_16 :
  cover property (header_valid && header.job.list == ListCountW'(16));
  c_sparse_0 :
  cover property (header_valid && header.job.sparse == SparseW'(0));
  c_sparse_16 :
  cover property (header_valid && header.job.sparse == SparseW'(16));

  // search events inside each engine
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    if (engine < EngineCount) begin : g_present
      logic                writeback_live;
      logic                writeback_constrained;
      logic                writeback_exhausted;
      logic                leaf_taken;
      logic                radius_valid;
      logic [ContextW-1:0] radius_ctx;
      logic [ RadiusW-1:0] radius_new;
      logic [ RadiusW-1:0] radius_old;
      logic                radius_list_phase;
      logic                insert_valid;
      logic                insert_full;

      assign writeback_live = u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.wb_live;
      assign writeback_constrained =
          u_backend.g_engine[engine].g_present.u_engine.u_tse.wb_op.constrained;
      assign writeback_exhausted =
          !u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.wb_complete &&
          u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.wb_out_of_budget;
      assign leaf_taken = u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.wb_leaf_taken;

      assign radius_valid = u_backend.g_engine[engine].g_present.u_engine.u_tse.list_radius_valid;
      assign radius_ctx = u_backend.g_engine[engine].g_present.u_engine.u_tse.list_radius_ctx;
      assign radius_new = u_backend.g_engine[engine].g_present.u_engine.u_tse.list_radius;
      assign radius_old =
          u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.radius_q[radius_ctx];
      assign radius_list_phase =
          u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.phase_q[radius_ctx] ==
          CtxSearch &&
          !u_backend.g_engine[engine].g_present.u_engine.u_tse.u_ctx.constrained_q[radius_ctx];

      assign insert_valid =
          u_backend.g_engine[engine].g_present.u_engine.u_tse.u_list.insert_valid_i;
      assign insert_full = u_backend.g_engine[engine].g_present.u_engine.u_tse.u_list.insert_full;

      c_exhausted_list :
      cover property (writeback_live && writeback_exhausted && !writeback_constrained);
      c_exhausted_rts :
      cover property (writeback_live && writeback_exhausted && writeback_constrained);
      c_list_replace_worst :
      cover property (insert_valid && insert_full);
      c_radius_shrink_list :
      cover property (radius_valid && radius_list_phase && radius_new < radius_old);
      c_radius_shrink_rts :
      cover property (leaf_taken && writeback_constrained);
    end
  end

  // tenants sharing the engines
  logic [NumTenants-1:0] holding;
  logic                  reset_beside_others;

  always_comb begin
    reset_beside_others = 1'b0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      holding[tenant] = u_backend.u_sched.held[tenant] != '0;
    end
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (cfg.tenant_flush[tenant] && holding[tenant] &&
          |(holding & ~cfg.tenant_flush & ~(NumTenants'(1) << tenant))) begin
        reset_beside_others = 1'b1;
      end
    end
  end

  c_four_tenants_active :
  cover property (&holding);
  c_tenant_reset_others_run :
  cover property (reset_beside_others);
  c_lent_context :
  cover property (u_backend.u_sched.issue && u_backend.u_sched.held[u_backend.u_sched.issue_tenant]
                  >= cfg.ctx_quota[u_backend.u_sched.issue_tenant]);

  // output flow control
  c_output_tready_low :
  cover property (llr_tvalid && !llr_tready);
  c_output_tenant_stall :
  cover property (|(u_backend.u_egress.head_done & ~llr_tenant_ready));

  // storage limits
  logic [           1:0] llr_beat_q;
  logic [NumTenants-1:0] slots_full;
  logic [NumTenants-1:0] rob_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_beat_q <= '0;
    end else if (llr_tvalid && llr_tready) begin
      llr_beat_q <= llr_tlast ? '0 : llr_beat_q + 1'b1;
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      slots_full[tenant] = u_backend.u_rstore.slot_count_q[tenant] == (RSlotW + 1)'(RSlots);
      rob_full[tenant]   = u_backend.u_sched.rob_used_q[tenant] == (RobW + 1)'(RobDepth);
    end
  end

  c_output_four_beats :
  cover property (llr_tvalid && llr_tready && llr_tlast && llr_beat_q == 2'd3);
  c_output_fifo_full :
  cover property (32'(u_backend.u_egress.u_out.fifo_count_q) == spt_egress_pkg::OutFifoDepth);
  c_r_slots_full :
  cover property (|slots_full);
  c_reorder_full :
  cover property (|rob_full);

  // faults and refusals
  c_fault_elems :
  cover property (fault_valid && fault_code == FaultElems);
  c_fault_layers :
  cover property (fault_valid && fault_code == FaultLayers);
  c_fault_group :
  cover property (fault_valid && fault_code == FaultGroup);
  c_fault_nvar :
  cover property (fault_valid && fault_code == FaultNvar);
  c_fault_list :
  cover property (fault_valid && fault_code == FaultList);
  c_fault_sparse :
  cover property (fault_valid && fault_code == FaultSparse);
  c_fault_budget :
  cover property (fault_valid && fault_code == FaultBudget);
  c_fault_early_last :
  cover property (fault_valid && fault_code == FaultEarlyLast);
  c_fault_late_last :
  cover property (fault_valid && fault_code == FaultLateLast);
  c_fault_overrun :
  cover property (fault_valid && fault_code == FaultOverrun);
  c_fault_cut :
  cover property (fault_valid && fault_code == FaultCut);
  c_fault_format :
  cover property (fault_valid && fault_code == FaultFormat);
  c_refused_queue_full :
  cover property (u_desc.sub_accept && cfg.tenant_en[submit_tenant] &&
                  !cfg.tenant_flush[submit_tenant] &&
                  queue_count[submit_tenant] == QueueCountW'(QueueDepth));

endmodule

bind spt_core spt_core_cover #(
    .EngineCount(EngineCount)
) u_spt_core_cover (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .cfg             (cfg),
    .submit_tenant   (csr_desc_submit_tenant),
    .queue_count     (desc_csr_queue_count),
    .fault_valid     (desc_csr_fault_valid),
    .fault_code      (desc_csr_fault_code),
    .llr_tvalid      (m_axis_llr_tvalid),
    .llr_tready      (m_axis_llr_tready),
    .llr_tlast       (m_axis_llr_tlast),
    .llr_tenant_ready(llr_tenant_ready)
);

module spt_csr
  import spt_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // the low address bits select a byte, and every access is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ AxilAddrW-1:0]                  s_axil_awaddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          s_axil_awvalid_i,
    output logic                                          s_axil_awready_o,
    input  logic        [ AxilDataW-1:0]                  s_axil_wdata_i,
    input  logic                                          s_axil_wvalid_i,
    output logic                                          s_axil_wready_o,
    output logic        [           1:0]                  s_axil_bresp_o,
    output logic                                          s_axil_bvalid_o,
    input  logic                                          s_axil_bready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ AxilAddrW-1:0]                  s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          s_axil_arvalid_i,
    output logic                                          s_axil_arready_o,
    output logic        [ AxilDataW-1:0]                  s_axil_rdata_o,
    output logic        [           1:0]                  s_axil_rresp_o,
    output logic                                          s_axil_rvalid_o,
    input  logic                                          s_axil_rready_i,
    input  logic                                          build_reduced_i,
    output spt_cfg_t                                      csr_cfg_o,
    output logic        [NumTenants-1:0]                  csr_rot_flush_o,
    output logic                                          csr_desc_submit_valid_o,
    output spt_tenant_t                                   csr_desc_submit_tenant_o,
    output spt_desc_t                                     csr_desc_submit_desc_o,
    input  logic                                          desc_csr_submit_done_i,
    input  logic                                          desc_csr_submit_ok_i,
    input  logic        [NumTenants-1:0][       TagW-1:0] desc_csr_next_tag_i,
    input  logic        [NumTenants-1:0][QueueCountW-1:0] desc_csr_queue_count_i,
    input  logic                                          desc_csr_done_valid_i,
    input  spt_tenant_t                                   desc_csr_done_tenant_i,
    input  spt_tag_t                                      desc_csr_done_tag_i,
    input  spt_fault_e                                    desc_csr_done_fault_i,
    input  logic                                          desc_csr_fault_valid_i,
    input  spt_tenant_t                                   desc_csr_fault_tenant_i,
    input  spt_tag_t                                      desc_csr_fault_tag_i,
    input  spt_fault_e                                    desc_csr_fault_code_i,
    input  spt_elems_t  [NumTenants-1:0]                  ing_csr_elem_in_i,
    input  logic        [NumTenants-1:0][            1:0] ing_csr_drop_i,
    input  logic        [NumTenants-1:0]                  ing_csr_apri_in_i,
    input  logic        [NumTenants-1:0]                  ing_csr_apri_drop_i,
    input  logic        [NumTenants-1:0][            4:0] sch_csr_nodes_i,
    input  logic        [NumTenants-1:0][  CtxQuotaW-1:0] sch_csr_ctx_held_i,
    input  logic        [NumTenants-1:0]                  egr_csr_elem_out_i,
    input  logic        [NumTenants-1:0]                  egr_csr_exhausted_i,
    input  logic        [NumTenants-1:0]                  flush_done_i,
    output logic        [NumTenants-1:0]                  irq_o
);

  // register offsets of the global page
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegTenantEn = 12'h008;
  localparam logic [11:0] RegTenantRst = 12'h00C;
  localparam logic [11:0] RegQuantum = 12'h010;
  localparam logic [11:0] RegLendLimit = 12'h014;
  localparam logic [11:0] RegCycles = 12'h018;
  localparam logic [11:0] RegFaultLog = 12'h01C;
  localparam logic [11:0] RegFaultLogStatus = 12'h020;
  localparam logic [11:0] RegWeight = 12'h030;
  localparam logic [11:0] RegCtxQuota = 12'h040;
  localparam logic [11:0] RegBudgetCap = 12'h050;
  localparam logic [11:0] RegClip = 12'h060;
  localparam logic [11:0] RegRtsThr = 12'h070;

  // reset values
  localparam logic [AxilDataW-1:0] IdValue = 32'h5350_544D;
  localparam logic [QuantumW-1:0] QuantumReset = QuantumW'(1024);
  localparam logic [BudgetW-1:0] LendLimitReset = BudgetW'(512);
  localparam logic [WeightW-1:0] WeightReset = WeightW'(1);
  localparam logic [CtxQuotaW-1:0] CtxQuotaReset = CtxQuotaW'(32);
  localparam logic [BudgetW-1:0] BudgetCapReset = '1;
  localparam logic [ClipW-1:0] ClipReset = ClipW'(64);
  localparam logic [ClipW-1:0] RtsThrReset = ClipW'(8);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  localparam int unsigned FaultLogDepth = 16;
  localparam int unsigned FaultLogW = $clog2(FaultLogDepth);

  typedef enum logic [1:0] {
    AxilIdle,
    AxilSubmit,
    AxilWriteResp,
    AxilReadResp
  } axil_state_e;

  typedef struct packed {
    spt_fault_e  code;
    spt_tenant_t tenant;
    spt_tag_t    tag;
  } fault_entry_t;

  // access sequencing
  axil_state_e                                     state_q;
  logic                                            aw_held_q;
  logic                                            w_held_q;
  logic                                            ar_held_q;
  logic         [    AxilAddrW-1:2]                aw_addr_q;
  logic         [    AxilDataW-1:0]                w_data_q;
  logic         [    AxilAddrW-1:2]                ar_addr_q;
  logic                                            accepting;
  logic                                            exec_write;
  logic                                            exec_read;
  logic         [    AxilAddrW-1:2]                access_addr;
  logic         [             11:0]                access_offset;
  logic                                            access_global;
  logic         [   NumTenants-1:0]                access_tenant;
  spt_tenant_t                                     access_tenant_index;
  logic                                            bvalid_q;
  logic         [              1:0]                bresp_q;
  logic                                            rvalid_q;
  logic         [              1:0]                rresp_q;
  logic         [    AxilDataW-1:0]                rdata_q;
  logic                                            submit_valid_q;
  spt_tenant_t                                     submit_tenant_q;

  // decode results
  logic                                            global_hit;
  logic         [    AxilDataW-1:0]                global_rdata;
  logic                                            access_hit;
  logic         [    AxilDataW-1:0]                access_rdata;
  logic                                            access_submit;
  logic                                            global_write;
  logic                                            tenant_index_hit;
  logic         [              1:0]                tenant_index;

  // global registers
  logic         [   NumTenants-1:0]                tenant_en_q;
  logic         [   NumTenants-1:0]                flush_q;
  logic         [   NumTenants-1:0]                flush_seen_q;
  logic         [   NumTenants-1:0]                flush_rot_n_q;
  logic         [   NumTenants-1:0]                tenant_clear;
  logic         [     QuantumW-1:0]                quantum_q;
  logic         [      BudgetW-1:0]                lend_limit_q;
  logic         [   NumTenants-1:0][  WeightW-1:0] weight_q;
  logic         [   NumTenants-1:0][CtxQuotaW-1:0] ctx_quota_q;
  logic         [   NumTenants-1:0][  BudgetW-1:0] budget_cap_q;
  logic         [   NumTenants-1:0][    ClipW-1:0] clip_q;
  logic         [   NumTenants-1:0][    ClipW-1:0] threshold_q;
  logic         [     CounterW-1:0]                cycles_q;

  // fault log
  fault_entry_t [FaultLogDepth-1:0]                fault_log_q;
  logic         [    FaultLogW-1:0]                fault_log_head_q;
  logic         [    FaultLogW-1:0]                fault_log_tail_q;
  logic         [      FaultLogW:0]                fault_log_count_q;
  logic                                            fault_log_lost_q;
  logic                                            fault_log_pop;
  logic                                            fault_log_push;
  fault_entry_t                                    fault_log_oldest;

  // tenant pages
  logic         [   NumTenants-1:0]                page_hit;
  logic         [   NumTenants-1:0]                page_submit;
  logic         [   NumTenants-1:0][AxilDataW-1:0] page_rdata;
  spt_desc_t    [   NumTenants-1:0]                page_desc;
  logic         [   NumTenants-1:0]                page_write;
  logic         [   NumTenants-1:0]                submit_refused;

  // handshakes
  assign accepting = state_q == AxilIdle && !ar_held_q && !(aw_held_q && w_held_q);
  assign s_axil_awready_o = accepting && !aw_held_q;
  assign s_axil_wready_o = accepting && !w_held_q;
  assign s_axil_arready_o = accepting && !aw_held_q && !w_held_q && !s_axil_awvalid_i &&
      !s_axil_wvalid_i;

  assign exec_write = state_q == AxilIdle && aw_held_q && w_held_q;
  assign exec_read = state_q == AxilIdle && ar_held_q;

  // address decode
  always_comb begin
    access_addr = aw_held_q ? aw_addr_q : ar_addr_q;
    access_offset = {access_addr[11:2], 2'b00};
    access_global = access_addr[15:12] == 4'd0;
    access_tenant_index = spt_tenant_t'(access_addr[15:12] - 4'd1);
    for (int unsigned t = 0; t < NumTenants; t++) begin
      access_tenant[t] = access_addr[15:12] == 4'(t + 1);
    end
    tenant_index_hit = access_offset[11:7] == 5'd0 && access_offset[6:4] >= RegWeight[6:4];
    tenant_index = access_offset[3:2];
  end

  // global page read and hit
  always_comb begin
    global_hit   = 1'b1;
    global_rdata = '0;
    unique case (access_offset)
      RegId: global_rdata = IdValue;
      RegBuild: global_rdata = {8'd0, 8'(NumContexts), 8'(NumEngines), 7'd0, build_reduced_i};
      RegTenantEn: global_rdata = AxilDataW'(tenant_en_q);
      RegTenantRst: global_rdata = AxilDataW'(flush_q);
      RegQuantum: global_rdata = AxilDataW'(quantum_q);
      RegLendLimit: global_rdata = AxilDataW'(lend_limit_q);
      RegCycles: global_rdata = cycles_q;
      RegFaultLog: begin
        if (fault_log_count_q != '0) begin
          global_rdata = {
            1'b1,
            3'd0,
            fault_log_oldest.code,
            6'd0,
            fault_log_oldest.tenant,
            8'd0,
            fault_log_oldest.tag
          };
        end
      end
      RegFaultLogStatus: global_rdata = {23'd0, fault_log_lost_q, 3'd0, fault_log_count_q};
      default: begin
        global_hit = tenant_index_hit;
        if (tenant_index_hit) begin
          unique case (access_offset[6:4])
            RegWeight[6:4]: global_rdata = AxilDataW'(weight_q[tenant_index]);
            RegCtxQuota[6:4]: global_rdata = AxilDataW'(ctx_quota_q[tenant_index]);
            RegBudgetCap[6:4]: global_rdata = AxilDataW'(budget_cap_q[tenant_index]);
            RegClip[6:4]: global_rdata = AxilDataW'(clip_q[tenant_index]);
            RegRtsThr[6:4]: global_rdata = AxilDataW'(threshold_q[tenant_index]);
            default: global_rdata = '0;
          endcase
        end
      end
    endcase
  end

  // selected page
  always_comb begin
    access_hit    = 1'b0;
    access_rdata  = '0;
    access_submit = 1'b0;
    if (access_global) begin
      access_hit   = global_hit;
      access_rdata = global_rdata;
    end else if (|access_tenant) begin
      access_hit    = page_hit[access_tenant_index];
      access_rdata  = page_rdata[access_tenant_index];
      access_submit = page_submit[access_tenant_index];
    end
    global_write = exec_write && access_global;
    for (int unsigned t = 0; t < NumTenants; t++) begin
      page_write[t] = exec_write && access_tenant[t] && !page_submit[t];
    end
  end

  // access state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= AxilIdle;
      aw_held_q       <= 1'b0;
      w_held_q        <= 1'b0;
      ar_held_q       <= 1'b0;
      bvalid_q        <= 1'b0;
      rvalid_q        <= 1'b0;
      submit_valid_q  <= 1'b0;
      submit_tenant_q <= '0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
      end
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_held_q <= 1'b1;
      end
      unique case (state_q)
        AxilIdle: begin
          if (exec_write) begin
            aw_held_q <= 1'b0;
            w_held_q  <= 1'b0;
            if (access_submit) begin
              submit_valid_q  <= 1'b1;
              submit_tenant_q <= access_tenant_index;
              state_q         <= AxilSubmit;
            end else begin
              bvalid_q <= 1'b1;
              state_q  <= AxilWriteResp;
            end
          end else if (exec_read) begin
            ar_held_q <= 1'b0;
            rvalid_q  <= 1'b1;
            state_q   <= AxilReadResp;
          end
        end
        AxilSubmit: begin
          if (desc_csr_submit_done_i) begin
            submit_valid_q <= 1'b0;
            bvalid_q       <= 1'b1;
            state_q        <= AxilWriteResp;
          end
        end
        AxilWriteResp: begin
          if (s_axil_bready_i) begin
            bvalid_q <= 1'b0;
            state_q  <= AxilIdle;
          end
        end
        default: begin
          if (s_axil_rready_i) begin
            rvalid_q <= 1'b0;
            state_q  <= AxilIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid_i && s_axil_awready_o) begin
      aw_addr_q <= s_axil_awaddr_i[AxilAddrW-1:2];
    end
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      w_data_q <= s_axil_wdata_i;
    end
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      ar_addr_q <= s_axil_araddr_i[AxilAddrW-1:2];
    end
    if (exec_write) begin
      bresp_q <= access_hit ? RespOkay : RespSlverr;
    end else if (state_q == AxilSubmit && desc_csr_submit_done_i) begin
      bresp_q <= desc_csr_submit_ok_i ? RespOkay : RespSlverr;
    end
    if (exec_read) begin
      rresp_q <= access_hit ? RespOkay : RespSlverr;
      rdata_q <= access_hit ? access_rdata : '0;
    end
  end

  // tenant reset, ended once flush was seen for two cycles and every unit is done
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      tenant_clear[t] = flush_q[t] && flush_seen_q[t] && flush_done_i[t];
    end
  end

  // The rotation gets its own copy of the flush, because its element pop depends on the flush
  // within the cycle and goes on into the antenna buffer, a path that synthesis sees only in two
  // halves on either side of the rotation. The copy is stored inverted, so that synthesis does not
  // merge it with flush_q and hang it at the end of that net's buffer chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= '0;
      flush_seen_q  <= '0;
      flush_rot_n_q <= '1;
    end else begin
      flush_seen_q <= flush_q & ~tenant_clear;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (tenant_clear[t]) begin
          flush_q[t]       <= 1'b0;
          flush_rot_n_q[t] <= 1'b1;
        end else if (global_write && access_offset == RegTenantRst && w_data_q[t]) begin
          flush_q[t]       <= 1'b1;
          flush_rot_n_q[t] <= 1'b0;
        end
      end
    end
  end

  assign csr_rot_flush_o = ~flush_rot_n_q;

  // administrator registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tenant_en_q  <= '0;
      quantum_q    <= QuantumReset;
      lend_limit_q <= LendLimitReset;
      weight_q     <= {NumTenants{WeightReset}};
      ctx_quota_q  <= {NumTenants{CtxQuotaReset}};
      budget_cap_q <= {NumTenants{BudgetCapReset}};
      clip_q       <= {NumTenants{ClipReset}};
      threshold_q  <= {NumTenants{RtsThrReset}};
    end else begin
      if (global_write) begin
        unique case (access_offset)
          RegTenantEn: tenant_en_q <= w_data_q[NumTenants-1:0];
          RegQuantum:
          quantum_q <= w_data_q[QuantumW-1:0] == '0 ? QuantumW'(1) : w_data_q[QuantumW-1:0];
          RegLendLimit: lend_limit_q <= w_data_q[BudgetW-1:0];
          default: begin
            if (tenant_index_hit) begin
              unique case (access_offset[6:4])
                RegWeight[6:4]:
                weight_q[tenant_index] <= w_data_q[WeightW-1:0] == '0 ?
                    WeightW'(1) : w_data_q[WeightW-1:0];
                RegCtxQuota[6:4]: ctx_quota_q[tenant_index] <= w_data_q[CtxQuotaW-1:0];
                RegBudgetCap[6:4]: budget_cap_q[tenant_index] <= w_data_q[BudgetW-1:0];
                RegClip[6:4]:
                clip_q[tenant_index] <= w_data_q[ClipW-1:0] == '0 ? ClipW'(1) : w_data_q[ClipW-1:0];
                RegRtsThr[6:4]: threshold_q[tenant_index] <= w_data_q[ClipW-1:0];
                default: ;
              endcase
            end
          end
        endcase
      end

      // a tenant reset wins over a write in its last cycle
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (tenant_clear[t]) begin
          tenant_en_q[t]  <= 1'b0;
          weight_q[t]     <= WeightReset;
          ctx_quota_q[t]  <= CtxQuotaReset;
          budget_cap_q[t] <= BudgetCapReset;
          clip_q[t]       <= ClipReset;
          threshold_q[t]  <= RtsThrReset;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // fault log, a pop in the same cycle makes room for a push into a full log
  assign fault_log_oldest = fault_log_q[fault_log_head_q];
  assign fault_log_pop = exec_read && access_global && access_offset == RegFaultLog &&
      fault_log_count_q != '0;
  assign fault_log_push = desc_csr_fault_valid_i &&
      (fault_log_count_q != (FaultLogW + 1)'(FaultLogDepth) || fault_log_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_log_head_q  <= '0;
      fault_log_tail_q  <= '0;
      fault_log_count_q <= '0;
      fault_log_lost_q  <= 1'b0;
    end else begin
      if (fault_log_pop) begin
        fault_log_head_q <= fault_log_head_q + 1'b1;
      end
      if (fault_log_push) begin
        fault_log_tail_q <= fault_log_tail_q + 1'b1;
      end
      if (fault_log_push && !fault_log_pop) begin
        fault_log_count_q <= fault_log_count_q + 1'b1;
      end else if (fault_log_pop && !fault_log_push) begin
        fault_log_count_q <= fault_log_count_q - 1'b1;
      end
      if (desc_csr_fault_valid_i && !fault_log_push) begin
        fault_log_lost_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_log_push) begin
      fault_log_q[fault_log_tail_q] <= '{
          code: desc_csr_fault_code_i,
          tenant: desc_csr_fault_tenant_i,
          tag: desc_csr_fault_tag_i
      };
    end
  end

  // tenant pages
  assign submit_refused = (state_q == AxilSubmit && desc_csr_submit_done_i &&
      !desc_csr_submit_ok_i) ? NumTenants'(1) << submit_tenant_q : '0;

  for (genvar t = 0; t < NumTenants; t++) begin : gen_page
    spt_csr_tenant u_page (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear_i      (tenant_clear[t]),
        .word_i       (access_offset[11:2]),
        .wr_en_i      (page_write[t]),
        .wr_data_i    (w_data_q),
        .hit_o        (page_hit[t]),
        .submit_hit_o (page_submit[t]),
        .rd_data_o    (page_rdata[t]),
        .desc_o       (page_desc[t]),
        .next_tag_i   (desc_csr_next_tag_i[t]),
        .queue_count_i(desc_csr_queue_count_i[t]),
        .done_valid_i (desc_csr_done_valid_i && desc_csr_done_tenant_i == spt_tenant_t'(t)),
        .done_tag_i   (desc_csr_done_tag_i),
        .done_fault_i (desc_csr_done_fault_i),
        .fault_valid_i(desc_csr_fault_valid_i && desc_csr_fault_tenant_i == spt_tenant_t'(t)),
        .fault_tag_i  (desc_csr_fault_tag_i),
        .fault_code_i (desc_csr_fault_code_i),
        .refused_i    (submit_refused[t]),
        .elem_in_i    (ing_csr_elem_in_i[t]),
        .drop_i       (ing_csr_drop_i[t]),
        .apri_in_i    (ing_csr_apri_in_i[t]),
        .apri_drop_i  (ing_csr_apri_drop_i[t]),
        .nodes_i      (sch_csr_nodes_i[t]),
        .ctx_held_i   (sch_csr_ctx_held_i[t]),
        .elem_out_i   (egr_csr_elem_out_i[t]),
        .exhausted_i  (egr_csr_exhausted_i[t]),
        .irq_o        (irq_o[t])
    );
  end

  // outputs
  always_comb begin
    csr_cfg_o              = '0;
    csr_cfg_o.tenant_en    = tenant_en_q;
    csr_cfg_o.tenant_flush = flush_q;
    csr_cfg_o.weight       = weight_q;
    csr_cfg_o.ctx_quota    = ctx_quota_q;
    csr_cfg_o.budget_cap   = budget_cap_q;
    csr_cfg_o.clip         = clip_q;
    csr_cfg_o.threshold    = threshold_q;
    csr_cfg_o.quantum      = quantum_q;
    csr_cfg_o.lend_limit   = lend_limit_q;
  end

  assign csr_desc_submit_valid_o  = submit_valid_q;
  assign csr_desc_submit_tenant_o = submit_tenant_q;
  assign csr_desc_submit_desc_o   = page_desc[submit_tenant_q];
  assign s_axil_bvalid_o          = bvalid_q;
  assign s_axil_bresp_o           = bresp_q;
  assign s_axil_rvalid_o          = rvalid_q;
  assign s_axil_rresp_o           = rresp_q;
  assign s_axil_rdata_o           = rdata_q;

endmodule

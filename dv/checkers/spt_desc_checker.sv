module spt_desc_checker
  import spt_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic        [NumTenants-1:0]                 flush,
    input logic                                         csr_desc_submit_valid_i,
    input spt_tenant_t                                  csr_desc_submit_tenant_i,
    input spt_desc_t                                    csr_desc_submit_desc_i,
    input logic                                         desc_csr_submit_done_o,
    input logic                                         desc_csr_done_valid_o,
    input spt_tenant_t                                  desc_csr_done_tenant_o,
    input spt_tag_t                                     desc_csr_done_tag_o,
    input logic                                         desc_csr_fault_valid_o,
    input spt_fault_e                                   desc_csr_fault_code_o,
    input logic        [NumTenants-1:0]                 desc_csr_flush_done_o,
    input logic                                         ing_desc_rd_req_i,
    input spt_tenant_t                                  ing_desc_rd_tenant_i,
    input spt_tag_t                                     ing_desc_rd_tag_i,
    input logic                                         desc_ing_rd_gnt_o,
    input logic                                         desc_ing_rd_valid_o,
    input logic                                         qrd_desc_rd_req_i,
    input spt_tenant_t                                  qrd_desc_rd_tenant_i,
    input spt_tag_t                                     qrd_desc_rd_tag_i,
    input logic                                         desc_qrd_rd_gnt_o,
    input logic                                         desc_qrd_rd_valid_o,
    input logic                                         ing_desc_close_valid_i,
    input spt_close_t                                   ing_desc_close_i,
    input logic                                         egr_desc_sent_valid_i,
    input spt_tenant_t                                  egr_desc_sent_tenant_i,
    input spt_tag_t                                     egr_desc_sent_tag_i,
    input spt_tag_t    [NumTenants-1:0]                 next_tag_q,
    input spt_tag_t    [NumTenants-1:0]                 head_q,
    input logic        [NumTenants-1:0][QueueDepth-1:0] closed_q,
    input logic        [NumTenants-1:0][QueueDepth-1:0] malformed_q,
    input logic        [NumTenants-1:0][QueueDepth-1:0] apri_q,
    input logic        [NumTenants-1:0]                 head_loaded_q,
    input logic        [NumTenants-1:0][  ElemCountW:0] head_accepted_q,
    input logic        [NumTenants-1:0]                 sent_valid_q,
    input spt_tag_t    [NumTenants-1:0]                 sent_tag_q,
    input logic        [NumTenants-1:0][  ElemCountW:0] sent_count_q,
    input logic                                         sub_write,
    input logic                                         close_take,
    input logic                                         recip_start,
    input logic                                         recip_done,
    input spt_job_t                                     job_wdata
);

  // start to done of the reciprocal unit: capture, normalize, 18 steps
  localparam int unsigned RecipLatency = 20;

  function automatic bit in_queue(spt_tag_t tag, spt_tag_t head, spt_tag_t next);
    return spt_tag_t'(tag - head) < spt_tag_t'(next - head);
  endfunction

  function automatic bit bits_in_queue(logic [QueueDepth-1:0] bits, spt_tag_t head, spt_tag_t next);
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      if (bits[slot] && !(QueueSlotW'(slot - head) < QueueSlotW'(next - head) ||
                          spt_tag_t'(next - head) == spt_tag_t'(QueueDepth))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic longint unsigned ref_isqrt(longint unsigned value);
    longint unsigned root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      longint unsigned trial = root | (64'd1 << bit_index);
      if (trial * trial <= value) begin
        root = trial;
      end
    end
    return root;
  endfunction

  function automatic int unsigned ref_bitlen(longint unsigned value);
    int unsigned length = 0;
    while (value != 0) begin
      length++;
      value >>= 1;
    end
    return length;
  endfunction

  // submit handshake
  logic                         submit_held_q;
  logic        [NumTenants-1:0] submit_flush_prev_q;
  spt_tenant_t                  submit_tenant_prev_q;
  spt_desc_t                    submit_desc_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      submit_held_q <= 1'b0;
    end else begin
      submit_held_q <= csr_desc_submit_valid_i && !desc_csr_submit_done_o;
    end
  end

  always_ff @(posedge clk) begin
    submit_flush_prev_q  <= flush;
    submit_tenant_prev_q <= csr_desc_submit_tenant_i;
    submit_desc_prev_q   <= csr_desc_submit_desc_i;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      submit_held_q |-> csr_desc_submit_valid_i &&
      csr_desc_submit_tenant_i == submit_tenant_prev_q &&
      (csr_desc_submit_desc_i == submit_desc_prev_q || flush[submit_tenant_prev_q] ||
       submit_flush_prev_q[submit_tenant_prev_q]));
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_csr_submit_done_o |-> csr_desc_submit_valid_i);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_csr_submit_done_o |=> !desc_csr_submit_done_o);
  assert property (@(posedge clk) disable iff (!rst_n) recip_start |-> ##RecipLatency recip_done);

  // job read port
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_rd_req_i && !desc_ing_rd_gnt_o |=>
      ing_desc_rd_req_i && $stable(
      ing_desc_rd_tenant_i
  ) && $stable(
      ing_desc_rd_tag_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      qrd_desc_rd_req_i && !desc_qrd_rd_gnt_o |=>
      qrd_desc_rd_req_i && $stable(
      qrd_desc_rd_tenant_i
  ) && $stable(
      qrd_desc_rd_tag_i
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ing_rd_gnt_o |-> ing_desc_rd_req_i && !desc_qrd_rd_gnt_o);
  assert property (@(posedge clk) disable iff (!rst_n) desc_qrd_rd_gnt_o |-> qrd_desc_rd_req_i);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ing_rd_gnt_o && qrd_desc_rd_req_i |=> desc_qrd_rd_gnt_o);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_qrd_rd_gnt_o && ing_desc_rd_req_i |=> desc_ing_rd_gnt_o);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_ing_rd_gnt_o |-> ##2 desc_ing_rd_valid_o);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_qrd_rd_gnt_o |-> ##2 desc_qrd_rd_valid_o);
  assert property (@(posedge clk) disable iff (!rst_n) desc_ing_rd_valid_o |-> $past(
      desc_ing_rd_gnt_o, 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n) desc_qrd_rd_valid_o |-> $past(
      desc_qrd_rd_gnt_o, 2
  ));

  // queue invariants
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n)
        spt_tag_t'(next_tag_q[t] - head_q[t]) <= spt_tag_t'(QueueDepth));
    assert property (@(posedge clk) disable iff (!rst_n) bits_in_queue(
        closed_q[t], head_q[t], next_tag_q[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) (malformed_q[t] & ~closed_q[t]) == '0);
    // a job is marked flagged only while it is queued
    assert property (@(posedge clk) disable iff (!rst_n) bits_in_queue(
        apri_q[t], head_q[t], next_tag_q[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) sent_valid_q[t] |-> in_queue(
        sent_tag_q[t], head_q[t], next_tag_q[t]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        head_loaded_q[t] && sent_valid_q[t] && sent_tag_q[t] == head_q[t] |->
        sent_count_q[t] <= head_accepted_q[t]);
    assert property (@(posedge clk) disable iff (!rst_n) desc_csr_flush_done_o[t] |-> $past(
        flush[t]
    ) && closed_q[t] == '0 && next_tag_q[t] == head_q[t]);
  end

  // inputs from the ingress and the egress
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_close_valid_i && !flush[ing_desc_close_i.tenant] |->
      in_queue(
      ing_desc_close_i.tag, head_q[ing_desc_close_i.tenant], next_tag_q[ing_desc_close_i.tenant]
  ) && !closed_q[ing_desc_close_i.tenant][ing_desc_close_i.tag[QueueSlotW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_desc_sent_valid_i && !flush[egr_desc_sent_tenant_i] |->
      in_queue(
      egr_desc_sent_tag_i, head_q[egr_desc_sent_tenant_i], next_tag_q[egr_desc_sent_tenant_i]
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(sub_write && close_take));

  // events
  logic [NumTenants-1:0] flush_prev_q;

  always_ff @(posedge clk) begin
    flush_prev_q <= flush;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      desc_csr_done_valid_o |-> !flush_prev_q[desc_csr_done_tenant_o]);
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_csr_fault_valid_o |-> desc_csr_fault_code_o != FaultNone);

  // completions in tag order per tenant
  spt_tag_t [NumTenants-1:0] expected_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_done_q <= '0;
    end else begin
      if (desc_csr_done_valid_o) begin
        assert (desc_csr_done_tag_o == expected_done_q[desc_csr_done_tenant_o])
        else
          $error(
              "completion of tag %0d, expected %0d",
              desc_csr_done_tag_o,
              expected_done_q[desc_csr_done_tenant_o]
          );
        expected_done_q[desc_csr_done_tenant_o] <= desc_csr_done_tag_o + 1'b1;
      end
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush[t]) begin
          expected_done_q[t] <= next_tag_q[t];
        end
      end
    end
  end

  // per-job constants against an independent computation
  always_ff @(posedge clk) begin
    if (rst_n && sub_write && job_wdata.desc.nvar != '0) begin
      longint unsigned nvar;
      longint unsigned quotient;
      nvar = longint'(job_wdata.desc.nvar);
      quotient = (64'd1 << (ref_bitlen(nvar) + 16)) / nvar;
      if (quotient >= (64'd1 << InvMantW)) begin
        quotient = (64'd1 << InvMantW) - 1;
      end
      assert (longint'(job_wdata.sigma) == ref_isqrt(nvar * 256))
      else $error("sigma %0d for v %0d", job_wdata.sigma, nvar);
      assert (longint'(job_wdata.inv_mant) == quotient)
      else $error("inv_mant %0d for v %0d", job_wdata.inv_mant, nvar);
      assert (job_wdata.inv_shift == InvShiftW'(ref_bitlen(nvar)))
      else $error("inv_shift %0d for v %0d", job_wdata.inv_shift, nvar);
      assert (longint'(job_wdata.clip_radius) == longint'(job_wdata.clip) * nvar)
      else $error("clip_radius %0d", job_wdata.clip_radius);
      assert (longint'(job_wdata.thr_radius) == longint'(job_wdata.threshold) * nvar)
      else $error("thr_radius %0d", job_wdata.thr_radius);
    end
  end

endmodule

bind spt_desc spt_desc_checker u_spt_desc_checker (.*);

module spt_ingress_track
  import spt_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic        [NumTenants-1:0]                 flush_i,
    input  spt_tag_t    [NumTenants-1:0]                 next_tag_i,
    input  logic        [NumTenants-1:0][QueueDepth-1:0] malformed_i,
    output logic        [NumTenants-1:0]                 fetch_req_o,
    output spt_tag_t    [NumTenants-1:0]                 fetch_tag_o,
    input  logic        [NumTenants-1:0]                 fetch_take_i,
    input  logic                                         fetch_valid_i,
    input  spt_tenant_t                                  fetch_tenant_i,
    input  spt_tag_t                                     fetch_tag_i,
    input  spt_job_t                                     fetch_job_i,
    input  logic        [NumTenants-1:0]                 close_i,
    input  logic        [NumTenants-1:0]                 close_next_i,
    output logic        [NumTenants-1:0]                 cur_valid_o,
    output spt_tag_t    [NumTenants-1:0]                 cur_tag_o,
    output spt_job_t    [NumTenants-1:0]                 cur_job_o,
    output logic        [NumTenants-1:0]                 nxt_valid_o,
    output spt_tag_t    [NumTenants-1:0]                 nxt_tag_o,
    output spt_job_t    [NumTenants-1:0]                 nxt_job_o,
    output spt_tag_t    [NumTenants-1:0]                 pos_o,
    output logic        [NumTenants-1:0]                 busy_o
);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    spt_tag_t                  pos_q;
    logic                      cur_valid_q;
    spt_tag_t                  cur_tag_q;
    spt_job_t                  cur_job_q;
    logic                      nxt_valid_q;
    spt_tag_t                  nxt_tag_q;
    spt_job_t                  nxt_job_q;
    logic                      pend_q;

    spt_tag_t                  queued;
    logic     [QueueDepth-1:0] good;
    logic     [QueueDepth-1:0] in_range;
    logic     [QueueDepth-1:0] candidates;
    logic     [QueueDepth-1:0] later;
    logic                      first_found;
    logic     [QueueSlotW-1:0] first_index;
    logic                      second_found;
    logic     [QueueSlotW-1:0] second_index;

    spt_tag_t                  search_pos_q;
    spt_tag_t                  search_end_q;
    logic                      search_ok_q;
    logic                      search_a_found_q;
    spt_tag_t                  search_a_q;
    logic                      search_b_found_q;
    spt_tag_t                  search_b_q;
    logic                      search_valid;

    logic                      take_return;
    logic                      load_cur;
    logic                      load_nxt;

    // queued jobs seen from the ingest position
    assign queued = next_tag_i[t] - pos_q;
    assign good   = ~QueueDepth'({malformed_i[t], malformed_i[t]} >> pos_q[QueueSlotW-1:0]);

    always_comb begin
      in_range = '0;
      for (int unsigned k = 0; k < QueueDepth; k++) begin
        in_range[k] = queued > spt_tag_t'(k);
      end
    end

    assign candidates = good & in_range;

    // first and second queued job that is not malformed
    always_comb begin
      first_found = 1'b0;
      first_index = '0;
      for (int k = QueueDepth - 1; k >= 0; k--) begin
        if (candidates[k]) begin
          first_found = 1'b1;
          first_index = QueueSlotW'(k);
        end
      end
    end

    always_comb begin
      later = candidates;
      later[first_index] = 1'b0;
      second_found = 1'b0;
      second_index = '0;
      for (int k = QueueDepth - 1; k >= 0; k--) begin
        if (later[k]) begin
          second_found = 1'b1;
          second_index = QueueSlotW'(k);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        search_ok_q      <= 1'b0;
        search_pos_q     <= '0;
        search_end_q     <= '0;
        search_a_found_q <= 1'b0;
        search_a_q       <= '0;
        search_b_found_q <= 1'b0;
        search_b_q       <= '0;
      end else begin
        search_ok_q      <= !flush_i[t];
        search_pos_q     <= pos_q;
        search_end_q     <= next_tag_i[t];
        search_a_found_q <= first_found;
        search_a_q       <= pos_q + spt_tag_t'(first_index);
        search_b_found_q <= first_found && second_found;
        search_b_q       <= pos_q + spt_tag_t'(second_index);
      end
    end

    assign search_valid = search_ok_q && search_pos_q == pos_q;

    // parameter fetch
    assign fetch_req_o[t] = !pend_q && !flush_i[t] && search_valid &&
        (!cur_valid_q ? search_a_found_q && search_a_q == pos_q :
                        !nxt_valid_q && search_b_found_q);
    assign fetch_tag_o[t] = cur_valid_q ? search_b_q : search_a_q;

    assign take_return = fetch_valid_i && fetch_tenant_i == spt_tenant_t'(t) && !flush_i[t] &&
        !close_i[t] && search_valid;
    assign load_cur = take_return && !cur_valid_q && search_a_found_q &&
        search_a_q == pos_q && fetch_tag_i == pos_q;
    assign load_nxt = take_return && cur_valid_q && !nxt_valid_q && search_b_found_q &&
        fetch_tag_i == search_b_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q <= 1'b0;
      end else if (fetch_take_i[t]) begin
        pend_q <= 1'b1;
      end else if (fetch_valid_i && fetch_tenant_i == spt_tenant_t'(t)) begin
        pend_q <= 1'b0;
      end
    end

    // ingest position and prefetched jobs
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_q       <= '0;
        cur_valid_q <= 1'b0;
        cur_tag_q   <= '0;
        nxt_valid_q <= 1'b0;
        nxt_tag_q   <= '0;
      end else if (flush_i[t]) begin
        pos_q       <= next_tag_i[t];
        cur_valid_q <= 1'b0;
        nxt_valid_q <= 1'b0;
      end else if (close_i[t]) begin
        nxt_valid_q <= 1'b0;
        if (close_next_i[t]) begin
          pos_q       <= nxt_tag_q + 1'b1;
          cur_valid_q <= 1'b0;
        end else if (nxt_valid_q) begin
          pos_q       <= nxt_tag_q;
          cur_valid_q <= 1'b1;
          cur_tag_q   <= nxt_tag_q;
        end else begin
          pos_q       <= cur_tag_q + 1'b1;
          cur_valid_q <= 1'b0;
        end
      end else begin
        if (!cur_valid_q && search_valid) begin
          if (!search_a_found_q) begin
            pos_q <= search_end_q;
          end else if (search_a_q != pos_q) begin
            pos_q <= search_a_q;
          end
        end
        if (load_cur) begin
          cur_valid_q <= 1'b1;
          cur_tag_q   <= fetch_tag_i;
        end
        if (load_nxt) begin
          nxt_valid_q <= 1'b1;
          nxt_tag_q   <= fetch_tag_i;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (close_i[t] && !close_next_i[t] && nxt_valid_q) begin
        cur_job_q <= nxt_job_q;
      end else if (load_cur) begin
        cur_job_q <= fetch_job_i;
      end
      if (load_nxt) begin
        nxt_job_q <= fetch_job_i;
      end
    end

    assign cur_valid_o[t] = cur_valid_q;
    assign cur_tag_o[t]   = cur_tag_q;
    assign cur_job_o[t]   = cur_job_q;
    assign nxt_valid_o[t] = nxt_valid_q;
    assign nxt_tag_o[t]   = nxt_tag_q;
    assign nxt_job_o[t]   = nxt_job_q;
    assign pos_o[t]       = pos_q;
    assign busy_o[t]      = pend_q;

  end

endmodule

module spt_rstore_apri_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush,

    input logic                                             vec_valid,
    input spt_tenant_t                                      vec_tenant,
    input spt_vec_entry_t                                   vec_entry,
    input logic           [           ApriW-1:0]            vec_apri,
    input logic           [      NumTenants-1:0][VecFifoW-1:0] vq_wptr,
    input logic                                             vec_ren,
    input logic           [TenantW+VecFifoW-1:0]            vec_raddr,
    input logic                                             apri_ren,

    input logic           load_valid,
    input spt_load_beat_t load
);

  localparam int unsigned HdrW = $bits(spt_load_hdr_t);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // what each queue place was written with
  logic         [NumTenants-1:0][VecFifoDepth-1:0]            written_q;
  spt_elem_id_t                                               elem_q     [NumTenants][VecFifoDepth];
  logic         [     ApriW-1:0]                              block_q    [NumTenants][VecFifoDepth];

  spt_tenant_t                                                read_tenant;
  logic         [  VecFifoW-1:0]                              read_entry;

  assign read_tenant = spt_tenant_t'(vec_raddr[TenantW+VecFifoW-1-:TenantW]);
  assign read_entry  = vec_raddr[VecFifoW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush[t]) begin
          written_q[t] <= '0;
        end else if (vec_valid && vec_tenant == spt_tenant_t'(t)) begin
          written_q[t][vq_wptr[t]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_valid && !flush[vec_tenant]) begin
      elem_q[vec_tenant][vq_wptr[vec_tenant]]  <= vec_entry.elem;
      block_q[vec_tenant][vq_wptr[vec_tenant]] <= vec_apri;
    end
  end

  // the place read for the element that starts its load
  logic                      expect_valid_q;
  spt_tenant_t               expect_tenant_q;
  spt_elem_id_t              expect_elem_q;
  logic        [ApriW-1:0] expect_block_q;
  logic                      expect_apri_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
    end else if (vec_ren) begin
      expect_valid_q <= written_q[read_tenant][read_entry];
    end
  end

  always_ff @(posedge clk) begin
    if (vec_ren) begin
      expect_tenant_q <= read_tenant;
      expect_elem_q   <= elem_q[read_tenant][read_entry];
      expect_block_q  <= block_q[read_tenant][read_entry];
      expect_apri_q   <= apri_ren;
    end
  end

  // element on the bus
  spt_load_hdr_t                   hdr;
  logic          [LayerCountW-1:0] cur_layers_q;
  logic                            cur_apri_q;
  logic          [      ApriW-1:0] cur_block_q;

  assign hdr = spt_load_hdr_t'(load.data[HdrW-1:0]);

  always_ff @(posedge clk) begin
    if (load_valid && load.beat == '0) begin
      cur_layers_q <= hdr.job.layers;
      cur_apri_q   <= hdr.job.apri;
      cur_block_q  <= expect_block_q;
    end
  end

  a_apri_read_with_vector :
  assert property (apri_ren |-> vec_ren);
  a_apri_read_written :
  assert property (vec_ren && !flush[read_tenant] |-> written_q[read_tenant][read_entry]);

  // the header names the element written at the place read, and the block read there is its own
  a_apri_header_pairing :
  assert property (load_valid && load.beat == '0 |->
                   expect_valid_q && hdr.tenant == expect_tenant_q && hdr.elem == expect_elem_q)
  else
    $error(
        "load of t%0d tag %0d index %0d reads the place written for t%0d tag %0d index %0d",
        hdr.tenant,
        hdr.elem.tag,
        hdr.elem.index,
        expect_tenant_q,
        expect_elem_q.tag,
        expect_elem_q.index
    );
  a_apri_read_flagged :
  assert property (load_valid && load.beat == '0 |-> expect_apri_q == hdr.job.apri);
  a_apri_unflagged_zero :
  assert property (load_valid && load.beat == '0 && !hdr.job.apri |-> expect_block_q == '0);

  // a-priori words of the block after the vector words
  for (genvar half = 0; half < LoadWordsPerBeat; half++) begin : gen_half
    logic [LoadBeatW-1:0] word;
    logic [LoadBeatW-1:0] first;
    logic [LoadBeatW-1:0] total;
    logic [SlotDataW-1:0] expected;

    always_comb begin
      word = {load.beat[LoadBeatW-2:0], 1'(half)};
      first = load_words(cur_layers_q);
      total = elem_load_words(cur_layers_q, cur_apri_q);
      expected = word == first ? cur_block_q[SlotDataW-1:0] : cur_block_q[ApriW-1:SlotDataW];
    end

    a_apri_word :
    assert property (load_valid && load.beat != '0 && word >= first && word < total |->
                     load.data[SlotDataW*half+:SlotDataW] == expected)
    else $error("a-priori word %0d on engine %0d differs from the block written", word - first, load.engine);
  end

  c_apri_load_4 :
  cover property (load_valid && load.last && cur_apri_q && cur_layers_q == LayerCountW'(4));
  c_apri_load_8 :
  cover property (load_valid && load.last && cur_apri_q && cur_layers_q == LayerCountW'(8));

endmodule

bind spt_rstore spt_rstore_apri_checker u_spt_rstore_apri_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (cfg_i.tenant_flush),
    .vec_valid (fe_sto_vec_valid_i),
    .vec_tenant(fe_sto_vec_tenant_i),
    .vec_entry (fe_sto_vec_entry_i),
    .vec_apri  (fe_sto_vec_apri_i),
    .vq_wptr   (vq_wptr_q),
    .vec_ren   (vec_ren),
    .vec_raddr (vec_raddr),
    .apri_ren  (apri_ren),
    .load_valid(sto_eng_load_valid_o),
    .load      (sto_eng_load_o)
);

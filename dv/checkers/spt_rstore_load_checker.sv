module spt_rstore_load_checker
  import spt_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [ NumTenants-1:0] flush,
    input logic                             cmd_valid,
    input logic                             cmd_ready,
    input logic           [LayerCountW-1:0] cmd_layers,
    input logic                             pend_valid,
    input logic                             pend_hold,
    input logic           [    EngineW-1:0] pend_engine,
    input logic           [    EngineW-1:0] cur_engine,
    input logic                             cur_valid,
    input logic                             advance,
    input logic                             load_valid,
    input spt_load_beat_t                   load,
    input spt_tenant_t                      load_tenant,
    input logic           [            1:0] slot_rd_en,
    input logic                             vec_rd_en
);

  spt_load_hdr_t hdr;
  logic [LayerCountW-1:0] hdr_layers_q;
  logic hdr_apri_q;
  assign hdr = spt_load_hdr_t'(load.data[$bits(spt_load_hdr_t)-1:0]);

  // layer count of the element on the bus
  always_ff @(posedge clk) begin
    if (load_valid && load.beat == '0) begin
      hdr_layers_q <= hdr.job.layers;
      hdr_apri_q   <= hdr.job.apri;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // command register
  a_cmd_layers :
  assert property (cmd_valid && cmd_ready |-> cmd_layers inside {[1 : MaxLayers]});

  // the next element starts right after the last beat when one is pending, or a cycle later when
  // it goes to the same engine
  a_back_to_back :
  assert property (cur_valid && advance && pend_valid && pend_engine != cur_engine && flush == '0
                   |=> cur_valid);
  a_same_engine_gap :
  assert property (cur_valid && advance && pend_valid && pend_engine == cur_engine && flush == '0
                   |-> pend_hold ##1 !cur_valid ##1 (cur_valid || $past(
      flush != '0
  )));

  // beats of one element leave in order, one a cycle
  a_beat_order :
  assert property (load_valid && !load.last |=> (load_valid && load.beat == $past(
      load.beat
  ) + 1'b1 && load.engine == $past(
      load.engine
  ) && load.ctx == $past(
      load.ctx
  )) || flush[$past(
      load_tenant
  )]);
  a_first_beat :
  assert property (load_valid && load.last |=> !load_valid || load.beat == '0);
  a_engine_gap :
  assert property (load_valid && load.last |=> !load_valid || load.engine != $past(load.engine));
  a_beat_count :
  assert property (load_valid && load.last |->
                   load.beat == elem_load_beats(hdr_layers_q, hdr_apri_q) - 1'b1);
  a_header_tenant :
  assert property (load_valid && load.beat == '0 |-> hdr.tenant == load_tenant);
  a_header_pad :
  assert property (load_valid && load.beat == '0 |-> load.data[SlotDataW-1:$bits(
      spt_load_hdr_t
  )] == '0);
  a_odd_tail_zero :
  assert property (load_valid && load.last && elem_load_words(
      hdr_layers_q, hdr_apri_q
  ) % 2 == 1 |-> load.data[LoadDataW-1:SlotDataW] == '0);
  a_not_in_flush :
  assert property (load_valid |-> !flush[load_tenant]);
  a_vec_read_once :
  assert property (vec_rd_en |-> slot_rd_en[0]);

  c_back_to_back :
  cover property (load_valid && load.last ##1 load_valid && load.beat == '0);
  c_same_engine_gap :
  cover property (cur_valid && advance && pend_valid && pend_engine == cur_engine && flush == '0);

endmodule

bind spt_rstore_load spt_rstore_load_checker u_spt_rstore_load_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush_i),
    .cmd_valid  (cmd_valid_i),
    .cmd_ready  (cmd_ready_o),
    .cmd_layers (cmd_layers_i),
    .pend_valid (pend_valid_q),
    .pend_hold  (pend_hold),
    .pend_engine(pend_q.engine),
    .cur_engine (cur_q.engine),
    .cur_valid  (cur_valid_q),
    .advance    (advance),
    .load_valid (load_valid_o),
    .load       (load_o),
    .load_tenant(load_tenant_q),
    .slot_rd_en (slot_rd_en_o),
    .vec_rd_en  (vec_rd_en_o)
);

module spt_tse_load_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   beat_mine,
    input logic                   beat_header,
    input logic [  LoadBeatW-1:0] beat_index,
    input logic [LayerCountW-1:0] layers_q,
    input logic                   apri_q,
    input logic                   load_tse_last_valid_o,
    input logic                   start_now,
    input logic                   pending_q,
    input logic                   copy_active_q,
    input logic                   copy_finish
);

  // a header names a legal tree, and data beats stay inside the element
  assert property (@(posedge clk) disable iff (!rst_n) beat_header |-> beat_index == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      beat_mine && beat_index != '0 |-> layers_q inside {[1 : MaxLayers]} &&
      beat_index < elem_load_beats(
      layers_q, apri_q
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      load_tse_last_valid_o |-> beat_index == elem_load_beats(
      layers_q, apri_q
  ) - 1'b1);

  // the load bus leaves a cycle without a beat for this engine after the last beat of an element
  assert property (@(posedge clk) disable iff (!rst_n) load_tse_last_valid_o |=> !beat_mine);

  // at most one element waits for the row copy
  assert property (@(posedge clk) disable iff (!rst_n)
      load_tse_last_valid_o && !start_now |-> !pending_q && copy_active_q);

  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> copy_active_q);

  // no data beat reaches the a-priori stage while an element waits for its copy, which would
  // overwrite that element's bytes before its block is written
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> !(beat_mine && beat_index != '0));

  assert property (@(posedge clk) disable iff (!rst_n) pending_q |=> !pending_q || copy_finish);

endmodule

bind spt_tse_load spt_tse_load_checker u_spt_tse_load_checker (.*);

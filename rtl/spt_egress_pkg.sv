package spt_egress_pkg;

  import spt_pkg::*;

  localparam int unsigned BeatW = 2;
  localparam int unsigned ByteCountW = 5;
  localparam int unsigned OutFifoDepth = 2;

  // element record written with its last beat
  typedef struct packed {
    logic [BeatW-1:0]      last_beat;
    logic [ByteCountW-1:0] bytes;
    spt_tag_t              tag;
    logic                  last_of_job;
    logic                  exhausted;
  } egr_meta_t;

  // beat of the element on the output, with its position
  typedef struct packed {
    logic [BeatW-1:0]    beat;
    logic [LlrDataW-1:0] data;
  } egr_beat_t;

endpackage

package spt_qrd_pkg;

  import spt_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // each helper of the unit uses only its own sizes
  // working matrix: 72 rows in five chunks of 16 rows, rows 72 to 79 are zero
  localparam int unsigned Lanes = 16;
  localparam int unsigned Chunks = 5;
  localparam int unsigned ChunkW = 3;
  localparam int unsigned ColumnW = LayerW;
  localparam int unsigned BufferDepth = MaxLayers * Chunks;
  localparam int unsigned BufferAddrW = $clog2(BufferDepth);
  localparam int unsigned ChunkDataW = Lanes * 2 * QrdEntryW;

  // a sum of 72 squared 24-bit parts stays below 2^54
  localparam int unsigned NormW = 54;
  localparam int unsigned RootW = NormW / 2;
  localparam int unsigned RootNormW = 28;
  localparam int unsigned InvW = 19;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned DotW = 48;
  localparam int unsigned CycleCountW = 12;
  // verilator lint_on UNUSEDPARAM

  typedef struct packed {
    logic signed [QrdEntryW-1:0] im;
    logic signed [QrdEntryW-1:0] re;
  } spt_qrd_entry_t;

  typedef spt_qrd_entry_t [Lanes-1:0] spt_qrd_chunk_t;
  typedef spt_cplx16_t [Lanes-1:0] spt_qrd_qchunk_t;

  // column operation of the mac lanes
  typedef enum logic [1:0] {
    OpDot    = 2'd0,
    OpUpdate = 2'd1,
    OpCopy   = 2'd2
  } spt_qrd_op_e;

  typedef struct packed {
    spt_qrd_op_e        op;
    logic [ColumnW-1:0] col;
    logic [ChunkW-1:0]  chunk;
    logic               last;
    logic               pivot;
  } spt_qrd_op_t;

  // level-constant user bits: diagonal flag, sorted row, original column
  typedef struct packed {
    logic              diag;
    logic              spare;
    logic [LayerW-1:0] row;
    logic [LayerW-1:0] col;
  } spt_qrd_user_t;

  function automatic logic [BufferAddrW-1:0] buffer_addr(logic [ColumnW-1:0] col,
                                                         logic [ChunkW-1:0] chunk);
    buffer_addr = BufferAddrW'({col, 2'b00}) + BufferAddrW'(col) + BufferAddrW'(chunk);
  endfunction

endpackage

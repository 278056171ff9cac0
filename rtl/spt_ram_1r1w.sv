module spt_ram_1r1w #(
    parameter int unsigned Depth,
    parameter int unsigned Width
) (
    input  logic                     clk,
    input  logic                     wen_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    // bits written, all unless a user splits a word
    input  logic [        Width-1:0] wmask_i = '1,
    input  logic                     ren_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef SPT_ASAP7_MACROS
  localparam bit HasMacros = 1'b1;
`else
  localparam bit HasMacros = 1'b0;
`endif
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = HasMacros && Depth * Width > FlopLimitBits;

`ifdef SPT_ASAP7_MACROS

  // register-file macros of the platform
  localparam int unsigned MacroCount = 3;
  localparam int unsigned MacroDepth[MacroCount] = '{128, 64, 32};
  localparam int unsigned MacroWidth[MacroCount] = '{64, 64, 46};

  // fewest allocated bits, then fewest macros, then table order
  function automatic int unsigned choose_macro();
    int unsigned best_index = 0;
    int unsigned best_bits = 0;
    int unsigned best_tiles = 0;
    for (int unsigned index = 0; index < MacroCount; index++) begin
      int unsigned tiles;
      int unsigned bits;
      tiles = ((Depth + MacroDepth[index] - 1) / MacroDepth[index]) *
          ((Width + MacroWidth[index] - 1) / MacroWidth[index]);
      bits = tiles * MacroDepth[index] * MacroWidth[index];
      if (index == 0 || bits < best_bits || (bits == best_bits && tiles < best_tiles)) begin
        best_index = index;
        best_bits  = bits;
        best_tiles = tiles;
      end
    end
    return best_index;
  endfunction

  localparam int unsigned Choice = choose_macro();

  if (UseMacros) begin : gen_macros

    localparam int unsigned AddrWidth = $clog2(Depth);
    localparam int unsigned TileDepth = MacroDepth[Choice];
    localparam int unsigned TileWidth = MacroWidth[Choice];
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [     RowWidth-1:0] waddr_row;
    logic [     RowWidth-1:0] raddr_row;
    logic [     RowWidth-1:0] row_q;
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] padded_wmask;
    logic [  PaddedWidth-1:0] row_rdata    [Rows];

    assign tile_waddr   = TileAddrWidth'(waddr_i);
    assign tile_raddr   = TileAddrWidth'(raddr_i);
    assign padded_wdata = PaddedWidth'(wdata_i);
    assign padded_wmask = ~PaddedWidth'(~wmask_i);

    if (Rows > 1) begin : gen_row_decode
      assign waddr_row = waddr_i[AddrWidth-1:TileAddrWidth];
      assign raddr_row = raddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign waddr_row = '0;
      assign raddr_row = '0;
    end

    // row of the last read selects the output
    always_ff @(posedge clk) begin
      if (ren_i) begin
        row_q <= raddr_row;
      end
    end

    assign rdata_o = row_rdata[row_q][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_wen;
      logic row_ren;

      assign row_wen = wen_i && waddr_row == RowWidth'($unsigned(row));
      assign row_ren = ren_i && raddr_row == RowWidth'($unsigned(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_wmask;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*TileWidth+:TileWidth];
        assign tile_wmask = padded_wmask[column*TileWidth+:TileWidth];
        assign row_rdata[row][column*TileWidth+:TileWidth] = tile_rdata;

        // a read that meets a write to its address relies on the macro returning the old word
        case (Choice)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (tile_wmask)
            );
          end
        endcase
      end
    end

  end
`endif

  if (!UseMacros) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (wen_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk) begin
      if (ren_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end

endmodule

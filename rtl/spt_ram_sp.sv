module spt_ram_sp #(
    parameter int unsigned Depth,
    parameter int unsigned Width
) (
    input  logic                     clk,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef SPT_ASAP7_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = Depth * Width > FlopLimitBits;

  // one-port macros of the platform
  localparam int unsigned MacroCount = 9;
  localparam int unsigned MacroDepth[MacroCount] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int unsigned MacroWidth[MacroCount] = '{39, 256, 34, 32, 64, 256, 28, 25, 21};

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

    logic [TileAddrWidth-1:0] tile_addr;
    logic [     RowWidth-1:0] addr_row;
    logic [     RowWidth-1:0] row_q;
    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] row_rdata    [Rows];

    assign tile_addr = TileAddrWidth'(addr_i);

    if (Rows > 1) begin : gen_row_decode
      assign addr_row = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign addr_row = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata_i);

    // row of the last read selects the output
    always_ff @(posedge clk) begin
      if (en_i) begin
        row_q <= addr_row;
      end
    end

    assign rdata_o = row_rdata[row_q][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_enable;

      assign row_enable = en_i && addr_row == RowWidth'($unsigned(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*TileWidth+:TileWidth];
        assign row_rdata[row][column*TileWidth+:TileWidth] = tile_rdata;

        case (Choice)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

  end
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    // a write also loads the old word, which callers must treat as undefined
    always_ff @(posedge clk) begin
      if (en_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end

endmodule

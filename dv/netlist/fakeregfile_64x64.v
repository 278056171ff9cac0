module fakeregfile_64x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 5:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 5:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  reg [63:0] mem[64];

  // the replay starts every word at 0, because the RTL run it follows starts at values, not X
`ifdef SPT_NETSIM_ZERO_INIT
  initial begin
    rdata_out = '0;
    for (int i = 0; i < 64; i++) mem[i] = '0;
  end
`endif

  // a read in the cycle of a write to its address returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule

module spt_rot_qbuf
  import spt_pkg::*;
#(
    parameter int unsigned AddrW = TenantW + QBufW + LayerW,
    parameter int unsigned Width = NumPorts * $bits(spt_cplx16_t)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  logic             wr_en_q;
  logic [AddrW-1:0] wr_addr_q;
  logic [Width-1:0] wr_data_q;

  // The write is registered here so that the macro's write pins are driven from flops of the same
  // layout, whose hold repair can see them. A column is read at least two cycles after its commit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= wr_en_i;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en_i) begin
      wr_addr_q <= wr_addr_i;
      wr_data_q <= wr_data_i;
    end
  end

  spt_ram_1r1w #(
      .Depth(1 << AddrW),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wen_i  (wr_en_q),
      .waddr_i(wr_addr_q),
      .wdata_i(wr_data_q),
      .ren_i  (rd_en_i),
      .raddr_i(rd_addr_i),
      .rdata_o(rd_data_o)
  );

endmodule

module spt_rst_copy (
    input  logic clk,
    input  logic rst_n_i,
    input  logic sync_rst_n_i,
    output logic rst_n_o
);

  logic release_q;

  // asserted with the block's reset, released one edge after the synchronizer
  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      release_q <= 1'b0;
    end else begin
      release_q <= sync_rst_n_i;
    end
  end

  assign rst_n_o = release_q;

endmodule

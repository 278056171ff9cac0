module spt_rst_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  logic meta_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      meta_q    <= 1'b0;
      release_q <= 1'b0;
    end else begin
      meta_q    <= 1'b1;
      release_q <= meta_q;
    end
  end

  assign rst_n_o = release_q;

endmodule

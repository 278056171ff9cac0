module spt_rts_apri_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            stage_valid_q,
    input logic            [         LayerW-1:0]           stage_row_q,
    input spt_lambda_row_t                                 acc_q,
    input logic            [   BitPositions-1:0]           valid_positions_q,
    input spt_lambda_t     [MaxBitsPerLayer-1:0]           row_apri_lambda,
    input logic            [MaxBitsPerLayer-1:0]           row_apri_valid
);

  // the layer registered a cycle early still matches the working row when the compare reads it
  for (genvar i = 0; i < MaxBitsPerLayer; i++) begin : gen_position
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid_q |-> row_apri_lambda[i] == acc_q[stage_row_q*MaxBitsPerLayer+i] &&
        row_apri_valid[i] == valid_positions_q[stage_row_q*MaxBitsPerLayer+i]);
  end

endmodule

bind spt_rts spt_rts_apri_checker u_spt_rts_apri_checker (
    .*,
    .stage_valid_q    (u_apri.stage_valid_q),
    .stage_row_q      (u_apri.stage_row_q),
    .acc_q            (u_row.acc_q),
    .valid_positions_q(u_row.valid_positions_q)
);

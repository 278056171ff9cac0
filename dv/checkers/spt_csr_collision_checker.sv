module spt_csr_collision_checker
  import spt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear_i,
    input logic [         11:2]               word_i,
    input logic                               wr_en_i,
    input logic [AxilDataW-1:0]               wr_data_i,
    input logic                               done_valid_i,
    input logic                               fault_valid_i,
    input logic [          8:0]               counter_write,
    input logic [          8:0][CounterW-1:0] counter_increment
);

  import "DPI-C" function void spt_collision_seen(input int kind);

  localparam logic [11:2] IrqStatusWord = 10'h010;
  localparam int KindIrqDone = 7;
  localparam int KindIrqFault = 8;
  localparam int KindResetEndWrite = 9;

  // report same-cycle collisions to the harness, which aims at them in the first seven counters
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < 7; index++) begin
        if (counter_write[index] && counter_increment[index] != '0) spt_collision_seen(index);
      end
      if (wr_en_i && word_i == IrqStatusWord && wr_data_i[0] && done_valid_i)
        spt_collision_seen(KindIrqDone);
      if (wr_en_i && word_i == IrqStatusWord && wr_data_i[1] && fault_valid_i)
        spt_collision_seen(KindIrqFault);
      if (clear_i && wr_en_i) spt_collision_seen(KindResetEndWrite);
    end
  end

endmodule

bind spt_csr_tenant spt_csr_collision_checker u_spt_csr_collision_checker (.*);

module spt_qrd_load_checker
  import spt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_q,
    input logic       abort_q,
    input logic       pipe_busy,
    input logic       col_first_q,
    input logic       qrd_ing_chan_rd_en_o,
    input logic [5:0] qrd_ing_chan_rd_addr_o,
    input logic       loaded_o
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StJob = 3'd2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // every load starts on an empty pipeline and a fresh column sum
  a_job_pipe_empty :
  assert property (state_q == StJob |-> !pipe_busy);
  a_first_read_fresh_sum :
  assert property (qrd_ing_chan_rd_en_o && qrd_ing_chan_rd_addr_o == '0 |-> col_first_q);

  // an aborted load never reports a loaded matrix
  a_abort_not_loaded :
  assert property (abort_q |-> !loaded_o);
  a_idle_clean :
  assert property (state_q == StIdle |-> !loaded_o);

endmodule

bind spt_qrd_load spt_qrd_load_checker u_spt_qrd_load_checker (.*);

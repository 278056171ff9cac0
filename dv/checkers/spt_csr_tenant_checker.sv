module spt_csr_tenant_checker
  import spt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear_i,
    input logic                     done_valid_i,
    input logic                     fault_valid_i,
    input logic                     irq_o,
    input logic [1:0]               irq_status_q,
    input logic [1:0]               irq_enable_q,
    input logic [8:0]               counter_write,
    input logic [8:0][CounterW-1:0] counter_increment,
    input logic [8:0][CounterW-1:0] counter_q
);

  // the interrupt follows status and enable in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == |(irq_status_q & irq_enable_q));

  // an event wins over a clearing write
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid_i && !clear_i |=> irq_status_q[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid_i && !clear_i |=> irq_status_q[1]);

  // tenant reset clears the page
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_i |=> irq_status_q == '0 && irq_enable_q == '0 && counter_q == '0);

  // a clearing write keeps the increment of its own cycle
  for (genvar index = 0; index < 9; index++) begin : gen_counter
    assert property (@(posedge clk) disable iff (!rst_n)
        counter_write[index] && !clear_i |=>
        counter_q[index] == $past(
        counter_increment[index]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        !counter_write[index] && !clear_i |=>
        counter_q[index] == $past(
        counter_q[index]
    ) + $past(
        counter_increment[index]
    ));
  end

endmodule

bind spt_csr_tenant spt_csr_tenant_checker u_spt_csr_tenant_checker (.*);

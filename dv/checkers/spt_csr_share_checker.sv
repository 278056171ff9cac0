module spt_csr_share_checker
  import spt_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input spt_elems_t [NumTenants-1:0] ing_csr_elem_in_i
);

  // the front-end share test counts the accepted elements that wait for the rotation
  import "DPI-C" function void spt_frontend_event(
    input int unit,
    input int kind,
    input int tenant,
    input int ready,
    input int cycles
  );

  localparam int unsigned UnitIngress = 2;
  localparam int unsigned KindAccepted = 3;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (ing_csr_elem_in_i[t] != '0) begin
          spt_frontend_event(UnitIngress, KindAccepted, int'(t), 0, int'(ing_csr_elem_in_i[t]));
        end
      end
    end
  end

endmodule

bind spt_csr spt_csr_share_checker u_spt_csr_share_checker (.*);

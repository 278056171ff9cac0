module spt_tse_pd_checker
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        issue_valid_i,
    input logic signed [SymValueW-1:0] issue_sym_re_i[RowSlots],
    input logic signed [SymValueW-1:0] issue_sym_im_i[RowSlots]
);

  // the shift decoding covers zero and the odd symbol values of 256-QAM
  function automatic logic decodable(logic signed [SymValueW-1:0] value);
    decodable = value == '0 || (value[0] && value >= -15 && value <= 15);
  endfunction

  for (genvar j = 0; j < RowSlots; j++) begin : gen_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid_i |-> decodable(issue_sym_re_i[j]) && decodable(issue_sym_im_i[j]));
  end

endmodule

bind spt_tse_pd spt_tse_pd_checker u_spt_tse_pd_checker (.*);

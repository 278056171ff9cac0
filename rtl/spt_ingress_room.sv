module spt_ingress_room #(
    parameter int unsigned OccW  = 2,
    parameter int unsigned Depth = 2
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            en_i,
    input  logic            flush_i,
    input  logic            start_i,
    input  logic [OccW-1:0] occ_next_i,
    input  logic            partial_next_i,
    output logic            room_o
);

  logic room_q;
  logic room_held;
  logic room_open;
  logic room_last;

  // A beat arriving now reaches the unit state a cycle late, but a unit it starts must already be
  // counted in the next bit. Only the raw valid, tenant and TLAST bits enter start_i.
  assign room_held = occ_next_i + OccW'(partial_next_i) < OccW'(Depth);
  assign room_open = en_i && room_q && !partial_next_i;
  assign room_last = occ_next_i >= OccW'(Depth - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else if (flush_i) begin
      room_q <= 1'b0;
    end else begin
      room_q <= room_held && !(start_i && room_open && room_last);
    end
  end

  assign room_o = room_q;

endmodule

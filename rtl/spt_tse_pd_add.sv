module spt_tse_pd_add #(
    parameter int unsigned Width = 32
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(Width);

  // The carries are formed by a Kogge-Stone prefix tree, because the generic mapping turns a plain
  // add into a ripple chain. Every prefix node drives at most two others.
  logic [Width-1:0] generate_bits [Levels+1];
  logic [Width-1:0] propagate_bits[Levels+1];
  logic [Width-1:0] carry;

  always_comb begin
    generate_bits[0]  = a_i & b_i;
    propagate_bits[0] = a_i ^ b_i;
    for (int level = 0; level < Levels; level++) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index >= (1 << level)) begin
          generate_bits[level+1][bit_index] = generate_bits[level][bit_index] |
              (propagate_bits[level][bit_index] & generate_bits[level][bit_index-(1<<level)]);
          propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index] &
              propagate_bits[level][bit_index-(1<<level)];
        end else begin
          generate_bits[level+1][bit_index]  = generate_bits[level][bit_index];
          propagate_bits[level+1][bit_index] = propagate_bits[level][bit_index];
        end
      end
    end
    carry = {generate_bits[Levels][Width-2:0], 1'b0};
    sum_o = propagate_bits[0] ^ carry;
  end

endmodule

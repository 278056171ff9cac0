module spt_tse_pd_add #(
    parameter int unsigned Width  = 32,
    parameter bit          Sparse = 1'b0
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned TreeLevels = Sparse ? Levels + 1 : Levels;

  // The carries are formed by a Kogge-Stone prefix tree, because the generic mapping turns a plain
  // add into a ripple chain. Every prefix node drives at most two others.
  // A sparse tree (Han-Carlson) runs the prefix levels on the odd bits only and fills in each even
  // bit from the odd bit below it in one more level, for about half the nodes.
  logic [Width-1:0] generate_bits [TreeLevels+1];
  logic [Width-1:0] propagate_bits[TreeLevels+1];
  logic [Width-1:0] carry;

  always_comb begin
    generate_bits[0]  = a_i & b_i;
    propagate_bits[0] = a_i ^ b_i;

    // prefix levels
    for (int level = 0; level < Levels; level++) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index >= (1 << level) && (!Sparse || bit_index % 2 == 1)) begin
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

    // even bits of a sparse tree
    if (Sparse) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        if (bit_index >= 2 && bit_index % 2 == 0) begin
          generate_bits[Levels+1][bit_index] = generate_bits[Levels][bit_index] |
              (propagate_bits[Levels][bit_index] & generate_bits[Levels][bit_index-1]);
          propagate_bits[Levels+1][bit_index] = propagate_bits[Levels][bit_index] &
              propagate_bits[Levels][bit_index-1];
        end else begin
          generate_bits[Levels+1][bit_index]  = generate_bits[Levels][bit_index];
          propagate_bits[Levels+1][bit_index] = propagate_bits[Levels][bit_index];
        end
      end
    end

    carry = {generate_bits[TreeLevels][Width-2:0], 1'b0};
    sum_o = propagate_bits[0] ^ carry;
  end

endmodule

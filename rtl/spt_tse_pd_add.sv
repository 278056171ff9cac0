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

  // bits that take a prefix node at each level, the last being the even-bit level of a sparse tree
  typedef logic [Width-1:0] mask_t;
  typedef mask_t [TreeLevels-1:0] level_masks_t;

  function automatic level_masks_t node_masks();
    level_masks_t masks = '0;
    for (int unsigned level = 0; level < TreeLevels; level++) begin
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        if (level == Levels) masks[level][bit_index] = bit_index >= 2 && bit_index % 2 == 0;
        else masks[level][bit_index] = bit_index >= (1 << level) && (!Sparse || bit_index % 2 == 1);
      end
    end
    return masks;
  endfunction

  localparam level_masks_t NodeMasks = node_masks();

  // The carries are formed by a Kogge-Stone prefix tree, because the generic mapping turns a plain
  // add into a ripple chain. Every prefix node drives at most two others.
  // A sparse tree (Han-Carlson) runs the prefix levels on the odd bits only and fills in each even
  // bit from the odd bit below it in one more level, for about half the nodes.
  // Each level is written as whole-vector operations under a constant mask, which gives the same
  // gates as a loop over the bits and simulates in a few word operations.
  mask_t generate_bits [TreeLevels+1];
  mask_t propagate_bits[TreeLevels+1];

  always_comb begin
    generate_bits[0]  = a_i & b_i;
    propagate_bits[0] = a_i ^ b_i;

    for (int unsigned level = 0; level < TreeLevels; level++) begin
      int unsigned distance;
      distance = level == Levels ? 1 : 1 << level;
      generate_bits[level+1] = generate_bits[level] |
          (NodeMasks[level] & propagate_bits[level] & (generate_bits[level] << distance));
      propagate_bits[level+1] = propagate_bits[level] &
          (~NodeMasks[level] | (propagate_bits[level] << distance));
    end

    sum_o = propagate_bits[0] ^ {generate_bits[TreeLevels][Width-2:0], 1'b0};
  end

endmodule

module spt_tse_order
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                           fresh_i,
    input  logic signed    [  CenterW-1:0] center_i,
    input  spt_qam_e                       qam_i,
    input  logic           [PamPoints-1:0] allowed_i,
    input  logic           [PamPoints-1:0] remaining_i,
    input  logic           [SymIndexW-1:0] first_i,
    input  logic                           up_i,
    output spt_tse_child_t                 child_o
);

  localparam int unsigned RawW = CenterW - 7;

  logic signed [     RawW-1:0] start_raw;
  logic signed [SymValueW-1:0] start_value;
  logic signed [SymValueW-1:0] amax;
  logic        [SymIndexW-1:0] first;
  logic                        up;
  logic        [PamPoints-1:0] remaining;
  logic        [PamPoints-1:0] oriented;
  logic        [SymIndexW-1:0] origin;
  logic        [PamPoints-1:0] near_mask;
  logic        [PamPoints-1:0] far_mask;
  logic        [SymIndexW-1:0] near_index;
  logic        [SymIndexW-1:0] far_index;
  logic        [SymIndexW-1:0] near_distance;
  logic        [SymIndexW-1:0] far_distance;
  logic                        take_near;
  logic        [SymIndexW-1:0] chosen_oriented;
  logic        [SymIndexW-1:0] chosen;

  // first child and direction from the center
  assign amax = $signed({2'b00, qam_amax(qam_i)});
  assign start_raw = RawW'(center_i >>> 9) * 2 + 1;

  always_comb begin
    if (start_raw > RawW'(amax)) begin
      start_value = amax;
    end else if (start_raw < -RawW'(amax)) begin
      start_value = -amax;
    end else begin
      start_value = SymValueW'(start_raw);
    end
  end

  always_comb begin
    if (fresh_i) begin
      first     = SymIndexW'((start_value + amax) >>> 1);
      up        = center_i >= CenterW'(start_value) * 256;
      remaining = allowed_i;
    end else begin
      first     = first_i;
      up        = up_i;
      remaining = remaining_i;
    end
  end

  // mirror a downward order so the search always runs upward from the origin
  always_comb begin
    for (int i = 0; i < PamPoints; i++) begin
      oriented[i] = up ? remaining[i] : remaining[PamPoints-1-i];
    end
    origin = up ? first : SymIndexW'(PamPoints - 1) - first;
  end

  // nearest remaining child on each side of the origin
  always_comb begin
    for (int i = 0; i < PamPoints; i++) begin
      near_mask[i] = oriented[i] && SymIndexW'(i) >= origin;
      far_mask[i]  = oriented[i] && SymIndexW'(i) < origin;
    end
    near_index = '0;
    for (int i = PamPoints - 1; i >= 0; i--) begin
      if (near_mask[i]) near_index = SymIndexW'(i);
    end
    far_index = '0;
    for (int i = 0; i < PamPoints; i++) begin
      if (far_mask[i]) far_index = SymIndexW'(i);
    end
    near_distance = near_index - origin;
    far_distance  = origin - far_index;
  end

  // the upward side wins a tie because it comes first in the zigzag
  assign take_near = |near_mask && (~|far_mask || near_distance <= far_distance);
  assign chosen_oriented = take_near ? near_index : far_index;
  assign chosen = up ? chosen_oriented : SymIndexW'(PamPoints - 1) - chosen_oriented;

  always_comb begin
    child_o.index = chosen;
    child_o.remaining = remaining & ~(PamPoints'(1) << chosen);
    child_o.first = first;
    child_o.up = up;
  end

endmodule

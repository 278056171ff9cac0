module spt_rot_mac
  import spt_pkg::*;
#(
    parameter int unsigned CtrlW     = 1,
    parameter int unsigned LaneCount = NumPorts
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid_i,
    input  logic        [    CtrlW-1:0] in_ctrl_i,
    input  spt_cplx16_t [LaneCount-1:0] in_q_i,
    input  spt_cplx16_t [LaneCount-1:0] in_y_i,
    output logic                        out_valid_o,
    output logic        [    CtrlW-1:0] out_ctrl_o,
    output spt_cplx24_t                 out_ybar_o
);

  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned LaneW = ProdW + 1;
  localparam int unsigned Parts2 = (LaneCount + 1) / 2;
  localparam int unsigned Parts3 = (Parts2 + 3) / 4;
  localparam int unsigned Parts4 = (Parts3 + 3) / 4;
  localparam int unsigned Sum2W = LaneW + 1;
  localparam int unsigned Sum3W = Sum2W + $clog2((Parts2 < 4) ? Parts2 : 4);
  localparam int unsigned Sum4W = Sum3W + $clog2((Parts3 < 4) ? Parts3 : 4);
  localparam int unsigned Sum5W = Sum4W + 1;
  localparam int unsigned RoundShift = 11;
  localparam int unsigned ShiftedW = Sum5W - RoundShift;
  localparam int unsigned Stages = 6;

  typedef logic signed [LaneW-1:0] lane_t;
  typedef logic signed [Sum2W-1:0] sum2_t;
  typedef logic signed [Sum3W-1:0] sum3_t;
  typedef logic signed [Sum4W-1:0] sum4_t;
  typedef logic signed [Sum5W-1:0] sum5_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;

  // The tree has four adder stages and the last one adds two sums, so it takes at most 64 lanes.
  // A single lane would leave the shifted sum narrower than r.
  if (LaneCount < 2 || Parts4 > 2) begin : g_lane_count
    $error("spt_rot_mac: LaneCount must be 2 to 64");
  end

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][CtrlW-1:0] ctrl_q;

  lane_t [LaneCount-1:0] lane_re_s1;
  lane_t [LaneCount-1:0] lane_im_s1;
  sum2_t [Parts2-1:0] re_s2;
  sum2_t [Parts2-1:0] im_s2;
  sum3_t [Parts3-1:0] re_s3;
  sum3_t [Parts3-1:0] im_s3;
  sum4_t [Parts4-1:0] re_s4;
  sum4_t [Parts4-1:0] im_s4;
  sum5_t re_s5;
  sum5_t im_s5;
  spt_cplx24_t ybar_s6;

  lane_t [2*Parts2-1:0] lane_re;
  lane_t [2*Parts2-1:0] lane_im;
  sum2_t [4*Parts3-1:0] pair_re;
  sum2_t [4*Parts3-1:0] pair_im;
  sum3_t [4*Parts4-1:0] group_re;
  sum3_t [4*Parts4-1:0] group_im;
  sum4_t [1:0] half_re;
  sum4_t [1:0] half_im;

  // sums past the lane count read zero
  always_comb begin
    lane_re = '0;
    lane_im = '0;
    pair_re = '0;
    pair_im = '0;
    group_re = '0;
    group_im = '0;
    half_re = '0;
    half_im = '0;
    lane_re[LaneCount-1:0] = lane_re_s1;
    lane_im[LaneCount-1:0] = lane_im_s1;
    pair_re[Parts2-1:0] = re_s2;
    pair_im[Parts2-1:0] = im_s2;
    group_re[Parts3-1:0] = re_s3;
    group_im[Parts3-1:0] = im_s3;
    half_re[Parts4-1:0] = re_s4;
    half_im[Parts4-1:0] = im_s4;
  end

  // control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      ctrl_q[0] <= in_ctrl_i;
    end
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      if (valid_q[stage-1]) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
    end
  end

  // lane products of conj(q) * y
  always_ff @(posedge clk) begin
    if (in_valid_i) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        lane_re_s1[lane] <= lane_t'(in_q_i[lane].re) * lane_t'(in_y_i[lane].re) +
            lane_t'(in_q_i[lane].im) * lane_t'(in_y_i[lane].im);
        lane_im_s1[lane] <= lane_t'(in_q_i[lane].re) * lane_t'(in_y_i[lane].im) -
            lane_t'(in_q_i[lane].im) * lane_t'(in_y_i[lane].re);
      end
    end
  end

  // two lanes per partial sum
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned part = 0; part < Parts2; part++) begin
        re_s2[part] <= sum2_t'(lane_re[2*part]) + sum2_t'(lane_re[2*part+1]);
        im_s2[part] <= sum2_t'(lane_im[2*part]) + sum2_t'(lane_im[2*part+1]);
      end
    end
  end

  // adder tree
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned part = 0; part < Parts3; part++) begin
        re_s3[part] <= sum3_t'(pair_re[4*part]) + sum3_t'(pair_re[4*part+1]) +
            sum3_t'(pair_re[4*part+2]) + sum3_t'(pair_re[4*part+3]);
        im_s3[part] <= sum3_t'(pair_im[4*part]) + sum3_t'(pair_im[4*part+1]) +
            sum3_t'(pair_im[4*part+2]) + sum3_t'(pair_im[4*part+3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned part = 0; part < Parts4; part++) begin
        re_s4[part] <= sum4_t'(group_re[4*part]) + sum4_t'(group_re[4*part+1]) +
            sum4_t'(group_re[4*part+2]) + sum4_t'(group_re[4*part+3]);
        im_s4[part] <= sum4_t'(group_im[4*part]) + sum4_t'(group_im[4*part+1]) +
            sum4_t'(group_im[4*part+2]) + sum4_t'(group_im[4*part+3]);
      end
    end
  end

  // last add with the rounding constant
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      re_s5 <= sum5_t'(half_re[0]) + sum5_t'(half_re[1]) + sum5_t'(1 << (RoundShift - 1));
      im_s5 <= sum5_t'(half_im[0]) + sum5_t'(half_im[1]) + sum5_t'(1 << (RoundShift - 1));
    end
  end

  localparam shifted_t MaxValue = shifted_t'(2 ** (RW - 1) - 1);
  localparam shifted_t MinValue = -shifted_t'(2 ** (RW - 1));

  function automatic logic signed [RW-1:0] saturate(shifted_t value);
    if (value > MaxValue) begin
      return MaxValue[RW-1:0];
    end
    if (value < MinValue) begin
      return MinValue[RW-1:0];
    end
    return value[RW-1:0];
  endfunction

  // shift and saturate
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      ybar_s6.re <= saturate(shifted_t'(re_s5 >>> RoundShift));
      ybar_s6.im <= saturate(shifted_t'(im_s5 >>> RoundShift));
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign out_ctrl_o  = ctrl_q[Stages-1];
  assign out_ybar_o  = ybar_s6;

endmodule

module spt_rts_lambda
  import spt_pkg::*;
  import spt_tse_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               tse_kill_i   [NumContexts],
    input  logic                               pick_i,
    input  logic            [    ContextW-1:0] pick_ctx_i,
    input  logic                               start_req_i,
    output logic                               start_read_o,
    input  logic                               init_write_i,
    output logic                               leaf_write_o,
    input  spt_lambda_row_t                    acc_i,
    input  logic                               leaf_valid_i,
    input  logic            [    ContextW-1:0] leaf_ctx_i,
    input  logic            [     MetricW-1:0] leaf_metric_i,
    input  logic            [BitPositions-1:0] leaf_differ_i,
    input  logic                               llr_req_i,
    input  logic            [    ContextW-1:0] llr_ctx_i,
    output logic                               llr_gnt_o,
    output logic                               llr_valid_o,
    output spt_lambda_row_t                    rdata_o
);

  localparam int unsigned LambdaW = $bits(spt_lambda_row_t);
  localparam int unsigned RamGroups = 4;
  localparam int unsigned SliceW = (LambdaW + RamGroups - 1) / RamGroups;
  localparam int unsigned PaddedLambdaW = RamGroups * SliceW;

  // memory ports
  logic                                ram_ren;
  logic            [     ContextW-1:0] ram_raddr;
  logic                                ram_ren_b        [RamGroups];
  logic            [     ContextW-1:0] ram_raddr_b      [RamGroups];
  logic            [     ContextW-1:0] ram_ctx_q        [RamGroups];
  logic            [     ContextW-1:0] ram_ctx;
  logic            [PaddedLambdaW-1:0] ram_rdata_padded;
  spt_lambda_row_t                     ram_rdata;
  logic                                ram_wen          [RamGroups];
  logic            [     ContextW-1:0] ram_waddr        [RamGroups];
  spt_lambda_row_t                     ram_wdata;
  logic            [PaddedLambdaW-1:0] ram_wdata_padded;

  // leaf update, read then write
  logic                                leaf_valid_b;
  logic            [     ContextW-1:0] leaf_ctx_b;
  logic            [      MetricW-1:0] leaf_metric_b;
  logic            [ BitPositions-1:0] leaf_differ_b;
  logic                                leaf_valid_c;
  logic            [     ContextW-1:0] leaf_ctx_c;
  logic            [      MetricW-1:0] leaf_metric_c;
  logic            [ BitPositions-1:0] leaf_differ_c;
  spt_lambda_row_t                     leaf_row;

  logic                                seq_read_ok;
  logic                                llr_read_ok;
  logic                                start_read;
  logic                                llr_read_b;
  logic                                llr_read_c;

  // arbitration: leaf updates first
  assign ram_ctx = ram_ctx_q[0];
  assign seq_read_ok = !leaf_valid_i && !(leaf_valid_b && leaf_ctx_b == ram_ctx);
  assign start_read = start_req_i && seq_read_ok && !tse_kill_i[ram_ctx];
  assign llr_read_ok = !leaf_valid_i && !start_read && !(leaf_valid_b && leaf_ctx_b == llr_ctx_i);
  assign llr_gnt_o = llr_req_i && llr_read_ok;
  assign start_read_o = start_read;
  assign leaf_write_o = leaf_valid_c;

  always_comb begin
    ram_ren   = 1'b0;
    ram_raddr = '0;
    if (leaf_valid_i) begin
      ram_ren   = 1'b1;
      ram_raddr = leaf_ctx_i;
    end else if (start_read) begin
      ram_ren   = 1'b1;
      ram_raddr = ram_ctx;
    end else if (llr_gnt_o) begin
      ram_ren   = 1'b1;
      ram_raddr = llr_ctx_i;
    end
  end

  assign ram_wdata = leaf_valid_c ? leaf_row : acc_i;
  assign ram_wdata_padded = PaddedLambdaW'(ram_wdata);
  assign ram_rdata = spt_lambda_row_t'(ram_rdata_padded[LambdaW-1:0]);

  // The read request is registered one cycle ahead of the macros, once per group of macro columns,
  // so that no flop drives more than about 13 address pins. The copies carry keep so that synthesis
  // does not merge them back into one register.
  for (genvar group = 0; group < RamGroups; group++) begin : gen_lambda_group
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_ren_b[group]   <= 1'b0;
        ram_raddr_b[group] <= '0;
      end else begin
        ram_ren_b[group] <= ram_ren;
        if (ram_ren) begin
          ram_raddr_b[group] <= ram_raddr;
        end
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_ctx_q[group] <= '0;
      end else if (pick_i) begin
        ram_ctx_q[group] <= pick_ctx_i;
      end
    end

    assign ram_wen[group]   = leaf_valid_c || (init_write_i && !tse_kill_i[ram_ctx_q[group]]);
    assign ram_waddr[group] = leaf_valid_c ? leaf_ctx_c : ram_ctx_q[group];

    spt_ram_1r1w #(
        .Depth(NumContexts),
        .Width(SliceW)
    ) u_lambda_ram (
        .clk    (clk),
        .wen_i  (ram_wen[group]),
        .waddr_i(ram_waddr[group]),
        .wdata_i(ram_wdata_padded[group*SliceW+:SliceW]),
        .ren_i  (ram_ren_b[group]),
        .raddr_i(ram_raddr_b[group]),
        .rdata_o(ram_rdata_padded[group*SliceW+:SliceW])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_read_b <= 1'b0;
      llr_read_c <= 1'b0;
    end else begin
      llr_read_b <= llr_gnt_o;
      llr_read_c <= llr_read_b;
    end
  end

  assign llr_valid_o = llr_read_c;
  assign rdata_o = ram_rdata;

  // leaf of a constrained search lowers every counter-hypothesis it beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid_b <= 1'b0;
      leaf_valid_c <= 1'b0;
    end else begin
      leaf_valid_b <= leaf_valid_i;
      leaf_valid_c <= leaf_valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_valid_i) begin
      leaf_ctx_b    <= leaf_ctx_i;
      leaf_metric_b <= leaf_metric_i;
      leaf_differ_b <= leaf_differ_i;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_valid_b) begin
      leaf_ctx_c    <= leaf_ctx_b;
      leaf_metric_c <= leaf_metric_b;
      leaf_differ_c <= leaf_differ_b;
    end
  end

  always_comb begin
    leaf_row = ram_rdata;
    for (int i = 0; i < BitPositions; i++) begin
      if (leaf_differ_c[i] && (ram_rdata[i].missing || leaf_metric_c < ram_rdata[i].metric)) begin
        leaf_row[i] = '{missing: 1'b0, metric: leaf_metric_c};
      end
    end
  end

endmodule

module tb_spt_ram;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinimumChecks = 2000;
  localparam int unsigned SizeCount = 2;
  localparam int unsigned SizeDepth[SizeCount] = '{24, 320};
  localparam int unsigned SizeWidth[SizeCount] = '{13, 72};

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned checks[2*SizeCount];
  bit done[SizeCount];

  always #5 clk = ~clk;

  function automatic int unsigned pick_address(int unsigned depth);
    // half of the accesses hit a small window so reads meet recent writes
    if ($urandom_range(1) == 0) begin
      return $urandom_range(depth - 1, depth - 4);
    end
    return $urandom_range(depth - 1);
  endfunction

  for (genvar size = 0; size < SizeCount; size++) begin : gen_size
    localparam int unsigned Depth = SizeDepth[size];
    localparam int unsigned Width = SizeWidth[size];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic                 sp_en;
    logic                 sp_we;
    logic [AddrWidth-1:0] sp_addr;
    logic [    Width-1:0] sp_wdata;
    logic [    Width-1:0] sp_rdata;
    logic                 dual_wen;
    logic [AddrWidth-1:0] dual_waddr;
    logic [    Width-1:0] dual_wdata;
    logic                 dual_ren;
    logic [AddrWidth-1:0] dual_raddr;
    logic [    Width-1:0] dual_rdata;

    logic [    Width-1:0] sp_model            [Depth];
    bit                   sp_written          [Depth];
    logic [    Width-1:0] dual_model          [Depth];
    bit                   dual_written        [Depth];
    bit                   sp_pending = 1'b0;
    logic [    Width-1:0] sp_expected;
    bit                   dual_pending = 1'b0;
    logic [    Width-1:0] dual_expected;

    spt_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_sp (
        .clk    (clk),
        .en_i   (sp_en),
        .we_i   (sp_we),
        .addr_i (sp_addr),
        .wdata_i(sp_wdata),
        .rdata_o(sp_rdata)
    );

    spt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_1r1w (
        .clk    (clk),
        .wen_i  (dual_wen),
        .waddr_i(dual_waddr),
        .wdata_i(dual_wdata),
        .ren_i  (dual_ren),
        .raddr_i(dual_raddr),
        .rdata_o(dual_rdata)
    );

    // stimulus on the falling edge
    initial begin
      {sp_en, sp_we, dual_wen, dual_ren} = '0;
      repeat (Cycles) begin
        @(negedge clk);
        sp_en = $urandom_range(3) != 0;
        sp_we = $urandom_range(1) == 0;
        sp_addr = AddrWidth'(pick_address(Depth));
        sp_wdata = Width'({$urandom(), $urandom(), $urandom()});
        dual_wen = $urandom_range(2) != 0;
        dual_ren = $urandom_range(2) != 0;
        dual_waddr = AddrWidth'(pick_address(Depth));
        dual_raddr = $urandom_range(3) == 0 ? dual_waddr : AddrWidth'(pick_address(Depth));
        dual_wdata = Width'({$urandom(), $urandom(), $urandom()});
      end
      @(negedge clk);
      {sp_en, sp_we, dual_wen, dual_ren} = '0;
      repeat (2) @(negedge clk);
      done[size] = 1'b1;
    end

    // model and check on the rising edge, before the wrappers update
    always @(posedge clk) begin
      if (sp_pending) begin
        checks[2*size]++;
        if (sp_rdata !== sp_expected) begin
          errors++;
          $display("sp depth %0d: read %h, expected %h", Depth, sp_rdata, sp_expected);
        end
      end
      sp_pending = 1'b0;
      if (sp_en && sp_we) begin
        sp_model[sp_addr]   = sp_wdata;
        sp_written[sp_addr] = 1'b1;
      end else if (sp_en) begin
        sp_pending  = sp_written[sp_addr];
        sp_expected = sp_model[sp_addr];
      end

      if (dual_pending) begin
        checks[2*size+1]++;
        if (dual_rdata !== dual_expected) begin
          errors++;
          $display("1r1w depth %0d: read %h, expected %h", Depth, dual_rdata, dual_expected);
        end
      end
      dual_pending = 1'b0;
      if (dual_ren) begin
        dual_pending  = dual_written[dual_raddr];
        dual_expected = dual_model[dual_raddr];
      end
      if (dual_wen) begin
        dual_model[dual_waddr]   = dual_wdata;
        dual_written[dual_waddr] = 1'b1;
      end
    end
  end

  // verdict
  initial begin
    wait (done[0] && done[1]);
    for (int index = 0; index < 2 * SizeCount; index++) begin
      $display("checker %0d: %0d reads compared", index, checks[index]);
      if (checks[index] < MinimumChecks) begin
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule

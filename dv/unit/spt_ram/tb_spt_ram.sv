module tb_spt_ram;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinimumChecks = 2000;
  localparam int unsigned SizeCount = 2;
  localparam int unsigned SizeDepth[SizeCount] = '{24, 320};
  localparam int unsigned SizeWidth[SizeCount] = '{13, 72};

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned checks[SizeCount];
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

    logic                 dual_wen;
    logic [AddrWidth-1:0] dual_waddr;
    logic [    Width-1:0] dual_wdata;
    logic [    Width-1:0] dual_wmask;
    logic                 dual_ren;
    logic [AddrWidth-1:0] dual_raddr;
    logic [    Width-1:0] dual_rdata;

    logic [    Width-1:0] dual_model          [Depth];
    logic [    Width-1:0] dual_known          [Depth];
    bit                   dual_pending = 1'b0;
    logic [    Width-1:0] dual_expected;
    logic [    Width-1:0] dual_expected_known;

    initial begin
      for (int unsigned address = 0; address < Depth; address++) begin
        dual_known[address] = '0;
      end
    end

    spt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_1r1w (
        .clk    (clk),
        .wen_i  (dual_wen),
        .waddr_i(dual_waddr),
        .wdata_i(dual_wdata),
        .wmask_i(dual_wmask),
        .ren_i  (dual_ren),
        .raddr_i(dual_raddr),
        .rdata_o(dual_rdata)
    );

    // stimulus on the falling edge
    initial begin
      {dual_wen, dual_ren} = '0;
      repeat (Cycles) begin
        @(negedge clk);
        dual_wen = $urandom_range(2) != 0;
        dual_ren = $urandom_range(2) != 0;
        dual_waddr = AddrWidth'(pick_address(Depth));
        dual_raddr = $urandom_range(3) == 0 ? dual_waddr : AddrWidth'(pick_address(Depth));
        dual_wdata = Width'({$urandom(), $urandom(), $urandom()});
        // half of the writes change only some bits
        dual_wmask = $urandom_range(1) == 0 ? '1 : Width'({$urandom(), $urandom(), $urandom()});
      end
      @(negedge clk);
      {dual_wen, dual_ren} = '0;
      repeat (2) @(negedge clk);
      done[size] = 1'b1;
    end

    // model and check on the rising edge, before the wrappers update
    always @(posedge clk) begin
      if (dual_pending) begin
        checks[size]++;
        if (((dual_rdata ^ dual_expected) & dual_expected_known) != '0) begin
          errors++;
          $display("1r1w depth %0d: read %h, expected %h", Depth, dual_rdata, dual_expected);
        end
      end
      dual_pending = 1'b0;
      if (dual_ren) begin
        dual_pending        = dual_known[dual_raddr] != '0;
        dual_expected       = dual_model[dual_raddr];
        dual_expected_known = dual_known[dual_raddr];
      end
      if (dual_wen) begin
        dual_model[dual_waddr] = (dual_model[dual_waddr] & ~dual_wmask) | (dual_wdata & dual_wmask);
        dual_known[dual_waddr] |= dual_wmask;
      end
    end
  end

  // verdict
  initial begin
    wait (done[0] && done[1]);
    for (int index = 0; index < SizeCount; index++) begin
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

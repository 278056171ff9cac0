module spt_sched_drr_fv
  import spt_pkg::*;
#(
    parameter int unsigned WeightA = 1,
    parameter int unsigned WeightB = 2,
    parameter int unsigned Quantum = 3
) (
    input logic            clk,
    input logic [1:0]      contending,
    input logic [1:0][LayerCountW-1:0] layers,
    input logic [1:0] apri,
    input logic [1:0][BitCountW-1:0] bits,
    input logic [1:0][1:0] nodes,
    input logic            slot,
    input logic            ready
);

  localparam int unsigned ChargeW = 8;
  localparam int unsigned NodeW = 5;
  localparam int unsigned ElementNodes = 4;
  localparam int unsigned InFlight = 2;
  localparam int unsigned ChargeMax = int'(elem_load_beats(LayerCountW'(MaxLayers), 1'b1)) + MaxBits;
  localparam int Floor = 1 - int'(ChargeMax) - int'((InFlight + 1) * ElementNodes);
  localparam int unsigned AccW = 20;

  typedef logic signed [AccW-1:0] acc_t;

  logic                                      init_q = 1'b1;
  logic                                      rst_n;
  logic        [NumTenants-1:0]              contending_in;
  logic        [NumTenants-1:0][ChargeW-1:0] charge_in;
  logic        [           1:0][ChargeW-1:0] charge;
  logic        [NumTenants-1:0][  NodeW-1:0] nodes_in;
  logic        [NumTenants-1:0][WeightW-1:0] weight;
  logic                                      issue;
  spt_tenant_t                               issue_tenant;
  logic        [           1:0][        3:0] outstanding_q;
  logic                                      both_q;
  logic                                      replenish_q;
  acc_t        [           1:0]              deficit;
  acc_t        [           1:0]              deficit_q;
  acc_t        [           1:0]              credit;
  acc_t        [           1:0]              credit_q;
  acc_t        [           1:0]              spent;
  acc_t        [           1:0]              spent_q;

  // reset in the first cycle only
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end
  assign rst_n = !init_q;

  // two enabled tenants; the others are idle
  always_comb begin
    contending_in = {2'b00, contending};
    charge_in     = '0;
    nodes_in      = '0;
    weight        = '0;
    weight[0]     = WeightW'(WeightA);
    weight[1]     = WeightW'(WeightB);
    weight[2]     = 4'd1;
    weight[3]     = 4'd1;
    for (int unsigned t = 0; t < 2; t++) begin
      charge[t] = ChargeW'(elem_load_beats(layers[t], apri[t])) + ChargeW'(bits[t]);
      charge_in[t] = charge[t];
      nodes_in[t]  = NodeW'(nodes[t]);
    end
  end

  spt_sched_drr #(
      .ChargeW(ChargeW),
      .NodeW  (NodeW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tenant_en_i   (4'b0011),
      .tenant_flush_i(4'b0000),
      .weight_i      (weight),
      .quantum_i     (QuantumW'(Quantum)),
      .contending_i  (contending_in),
      .charge_i      (charge_in),
      .nodes_i       (nodes_in),
      .slot_i        (slot),
      .ready_i       (ready),
      .issue_o       (issue),
      .issue_tenant_o(issue_tenant)
  );

  // engines spend at most ElementNodes per issued element, with InFlight elements of work pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned t = 0; t < 2; t++) begin
        logic [4:0] next;
        next = 5'(outstanding_q[t]) - 5'(nodes[t]);
        if (issue && issue_tenant == spt_tenant_t'(t)) begin
          next = next + 5'(ElementNodes);
        end
        outstanding_q[t] <= next > 5'(InFlight * ElementNodes) ? 4'(InFlight * ElementNodes) : 4'(next);
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      assume (2'(nodes[t]) <= 2'(outstanding_q[t] > 4'd2 ? 4'd2 : outstanding_q[t]));
      // an element's overhead as the scheduler charges it, 2 to 8 coded bits a layer
      assume (layers[t] >= LayerCountW'(1) && layers[t] <= LayerCountW'(MaxLayers));
      assume (7'(bits[t]) >= 7'(2 * layers[t]) && 7'(bits[t]) <= 7'(MaxBitsPerLayer * layers[t]));
    end
  end

  // deficit change of one cycle while both tenants contend
  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      deficit[t] = acc_t'($signed(dut.deficit_q[t]));
      credit[t] = acc_t'(dut.credit_q[t]);
      spent[t]   = acc_t'(nodes[t]) + (issue && issue_tenant == spt_tenant_t'(t) ? acc_t'(charge[t]) : 0);
    end
  end

  always_ff @(posedge clk) begin
    both_q      <= contending == 2'b11 && rst_n;
    replenish_q <= dut.replenish;
    deficit_q   <= deficit;
    spent_q     <= spent;
    credit_q    <= credit;
  end

  logic settled_q = 1'b0;
  always_ff @(posedge clk) begin
    settled_q <= rst_n;
  end

  // share bound over windows in which both tenants contend at every refill
  // The wrapper keeps the weighted difference of the two services and not the two totals, because
  // the totals grow without limit while the difference is what the bound limits. The register is
  // wide enough for the bound plus one cycle's step, so it cannot wrap before an assertion fires.
  localparam int Overdraft = -Floor;
  localparam int ShareBound = int'(WeightB) * (int'(WeightA * Quantum) + Overdraft) +
      int'(WeightA) * (int'(WeightB * Quantum) + Overdraft);
  localparam acc_t Bound = acc_t'(ShareBound);
  localparam acc_t CapA = acc_t'(WeightA * Quantum);
  localparam acc_t CapB = acc_t'(WeightB * Quantum);

  logic       refill_loss;
  logic       window_q;
  acc_t       balance_q;
  acc_t       balance_step;
  acc_t [1:0] start_q;

  assign refill_loss  = dut.replenish && contending != 2'b11;
  assign balance_step = acc_t'(WeightB) * spent[0] - acc_t'(WeightA) * spent[1];

  always_ff @(posedge clk) begin
    if (!rst_n || refill_loss) begin
      window_q  <= 1'b0;
      balance_q <= '0;
    end else begin
      window_q  <= 1'b1;
      balance_q <= (window_q ? balance_q : '0) + balance_step;
      if (!window_q) begin
        start_q <= deficit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (settled_q) begin
      assert (!window_q || (balance_q <= Bound && balance_q >= -Bound));
      // induction helpers: the balance is the weighted change of the two deficits, and a window
      // starts from deficits inside their range
      assert (!window_q || balance_q == acc_t'(WeightB) * (start_q[0] - deficit[0]) -
              acc_t'(WeightA) * (start_q[1] - deficit[1]));
      assert (!window_q || (start_q[0] >= acc_t'(Floor) && start_q[0] <= CapA));
      assert (!window_q || (start_q[1] >= acc_t'(Floor) && start_q[1] <= CapB));
      cover (window_q && (balance_q > Bound / 2 || balance_q < -Bound / 2));
    end
  end

  always_ff @(posedge clk) begin
    if (settled_q) begin
      // credit of a round
      assert (credit[0] == acc_t'(WeightA * Quantum) && credit[1] == acc_t'(WeightB * Quantum));
      // at most one quantum saved, and an overdraft of at most one element and the pending work
      assert (deficit[0] <= acc_t'(WeightA * Quantum) && deficit[1] <= acc_t'(WeightB * Quantum));
      assert (deficit[0] >= acc_t'(Floor) && deficit[1] >= acc_t'(Floor));
      // the narrow copies of the deficits are exact
      assert (&dut.deficit_q[0][DeficitW-1:AccW-1] || !(|dut.deficit_q[0][DeficitW-1:AccW-1]));
      assert (&dut.deficit_q[1][DeficitW-1:AccW-1] || !(|dut.deficit_q[1][DeficitW-1:AccW-1]));
      // the floor leaves room for the work still pending
      assert (outstanding_q[0] <= 4'(InFlight * ElementNodes));
      assert (outstanding_q[1] <= 4'(InFlight * ElementNodes));
      assert (deficit[0] - acc_t'(outstanding_q[0]) >= acc_t'(Floor));
      assert (deficit[1] - acc_t'(outstanding_q[1]) >= acc_t'(Floor));
      // while both contend every unit of service is paid from the deficit and every round adds
      // the full credit, so no credit is lost
      assert (!both_q || deficit[0] == deficit_q[0] - spent_q[0] + (replenish_q ? credit_q[0] : 0));
      assert (!both_q || deficit[1] == deficit_q[1] - spent_q[1] + (replenish_q ? credit_q[1] : 0));
      cover (both_q && replenish_q && deficit_q[0] < 0 && deficit_q[1] < 0);
      cover (both_q && issue && issue_tenant == 2'd1 && deficit[1] == acc_t'(WeightB * Quantum));
      cover (issue && issue_tenant == 2'd0 && charge[0] == ChargeW'(ChargeMax));
    end
  end

endmodule

module spt_csr_tenant
  import spt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear_i,
    input  logic       [           11:2] word_i,
    input  logic                         wr_en_i,
    // no register of the tenant page is wider than 28 bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [  AxilDataW-1:0] wr_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         hit_o,
    output logic                         submit_hit_o,
    output logic       [  AxilDataW-1:0] rd_data_o,
    output spt_desc_t                    desc_o,
    input  spt_tag_t                     next_tag_i,
    input  logic       [QueueCountW-1:0] queue_count_i,
    input  logic                         done_valid_i,
    input  spt_tag_t                     done_tag_i,
    input  spt_fault_e                   done_fault_i,
    input  logic                         fault_valid_i,
    input  spt_tag_t                     fault_tag_i,
    input  spt_fault_e                   fault_code_i,
    input  logic                         refused_i,
    input  spt_elems_t                   elem_in_i,
    input  logic       [            1:0] drop_i,
    input  logic                         apri_in_i,
    input  logic                         apri_drop_i,
    input  logic       [            4:0] nodes_i,
    input  logic       [  CtxQuotaW-1:0] ctx_held_i,
    input  logic                         elem_out_i,
    input  logic                         exhausted_i,
    output logic                         irq_o
);

  // register offsets of the tenant page
  localparam logic [11:0] RegDescElems = 12'h000;
  localparam logic [11:0] RegDescGroup = 12'h004;
  localparam logic [11:0] RegDescLayers = 12'h008;
  localparam logic [11:0] RegDescQam = 12'h00C;
  localparam logic [11:0] RegDescNvar = 12'h010;
  localparam logic [11:0] RegDescList = 12'h014;
  localparam logic [11:0] RegDescSparse = 12'h018;
  localparam logic [11:0] RegDescBudget = 12'h01C;
  localparam logic [11:0] RegSubmit = 12'h020;
  localparam logic [11:0] RegNextTag = 12'h024;
  localparam logic [11:0] RegQueue = 12'h028;
  localparam logic [11:0] RegDoneCount = 12'h02C;
  localparam logic [11:0] RegLastDone = 12'h030;
  localparam logic [11:0] RegLastFault = 12'h034;
  localparam logic [11:0] RegCtxHeld = 12'h038;
  localparam logic [11:0] RegDescFlags = 12'h03C;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegCounterBase = 12'h050;

  localparam int unsigned IrqW = 2;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFault = 1;

  // counters in register order
  typedef enum logic [3:0] {
    CountElemsIn,
    CountElemsOut,
    CountNodes,
    CountExhausted,
    CountFaults,
    CountDropped,
    CountRefused,
    CountApriIn,
    CountApriDropped
  } counter_e;

  localparam int unsigned NumCounters = 9;
  localparam int unsigned CounterIndexW = 4;

  typedef struct packed {
    logic       valid;
    spt_fault_e fault;
    spt_tag_t   tag;
  } status_t;

  spt_desc_t                                   stage_q;
  logic      [         IrqW-1:0]               irq_status_q;
  logic      [         IrqW-1:0]               irq_status_d;
  logic      [         IrqW-1:0]               irq_enable_q;
  logic      [         IrqW-1:0]               irq_enable_d;
  logic                                        irq_q;
  logic      [     CounterW-1:0]               done_count_q;
  status_t                                     last_done_q;
  status_t                                     last_fault_q;
  logic      [  NumCounters-1:0][CounterW-1:0] counter_q;
  logic      [  NumCounters-1:0][CounterW-1:0] counter_increment;
  logic      [  NumCounters-1:0]               counter_write;

  logic      [             11:0]               word_offset;
  logic                                        counter_hit;
  logic      [              9:0]               counter_slot;
  logic      [CounterIndexW-1:0]               counter_index;

  assign word_offset = {word_i, 2'b00};
  assign counter_slot = word_offset[11:2] - RegCounterBase[11:2];
  assign counter_hit = word_offset[11:2] >= RegCounterBase[11:2] && counter_slot < 10'(NumCounters);
  assign counter_index = counter_slot[CounterIndexW-1:0];

  // staging registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (clear_i) begin
      stage_q <= '0;
    end else if (wr_en_i) begin
      unique case (word_offset)
        RegDescElems:  stage_q.elems <= wr_data_i[ElemCountW-1:0];
        RegDescGroup:  stage_q.group <= wr_data_i[GroupCountW-1:0];
        RegDescLayers: stage_q.layers <= wr_data_i[LayerCountW-1:0];
        RegDescQam:    stage_q.qam <= wr_data_i[2*MaxLayers-1:0];
        RegDescNvar:   stage_q.nvar <= wr_data_i[NvarW-1:0];
        RegDescList:   stage_q.list <= wr_data_i[ListCountW-1:0];
        RegDescSparse: stage_q.sparse <= wr_data_i[SparseW-1:0];
        RegDescBudget: stage_q.budget <= wr_data_i[BudgetW-1:0];
        RegDescFlags:  stage_q.apri <= wr_data_i[0];
        default:       ;
      endcase
    end
  end

  // interrupt status, an event wins over a clear in the same cycle
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (wr_en_i && word_offset == RegIrqStatus) begin
      irq_status_d = irq_status_q & ~wr_data_i[IrqW-1:0];
    end
    if (wr_en_i && word_offset == RegIrqEnable) begin
      irq_enable_d = wr_data_i[IrqW-1:0];
    end
    if (done_valid_i) begin
      irq_status_d[IrqDone] = 1'b1;
    end
    if (fault_valid_i) begin
      irq_status_d[IrqFault] = 1'b1;
    end
    if (clear_i) begin
      irq_status_d = '0;
      irq_enable_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  // completion and fault status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
      last_done_q  <= '0;
      last_fault_q <= '0;
    end else if (clear_i) begin
      done_count_q <= '0;
      last_done_q  <= '0;
      last_fault_q <= '0;
    end else begin
      if (done_valid_i) begin
        done_count_q <= done_count_q + 1'b1;
        last_done_q  <= '{valid: 1'b1, fault: done_fault_i, tag: done_tag_i};
      end
      if (fault_valid_i) begin
        last_fault_q <= '{valid: 1'b1, fault: fault_code_i, tag: fault_tag_i};
      end
    end
  end

  // counters, an increment in the cycle of a clearing write lands after the clear
  always_comb begin
    counter_increment                   = '0;
    counter_increment[CountElemsIn]     = CounterW'(elem_in_i);
    counter_increment[CountElemsOut]    = CounterW'(elem_out_i);
    counter_increment[CountNodes]       = CounterW'(nodes_i);
    counter_increment[CountExhausted]   = CounterW'(exhausted_i);
    counter_increment[CountFaults]      = CounterW'(fault_valid_i);
    counter_increment[CountDropped]     = CounterW'(drop_i);
    counter_increment[CountRefused]     = CounterW'(refused_i);
    counter_increment[CountApriIn]      = CounterW'(apri_in_i);
    counter_increment[CountApriDropped] = CounterW'(apri_drop_i);
    for (int unsigned index = 0; index < NumCounters; index++) begin
      counter_write[index] = wr_en_i && counter_hit && counter_index == CounterIndexW'(index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        if (clear_i) begin
          counter_q[index] <= '0;
        end else if (counter_write[index]) begin
          counter_q[index] <= counter_increment[index];
        end else begin
          counter_q[index] <= counter_q[index] + counter_increment[index];
        end
      end
    end
  end

  // read decode
  always_comb begin
    hit_o     = 1'b1;
    rd_data_o = '0;
    unique case (word_offset)
      RegDescElems:  rd_data_o = AxilDataW'(stage_q.elems);
      RegDescGroup:  rd_data_o = AxilDataW'(stage_q.group);
      RegDescLayers: rd_data_o = AxilDataW'(stage_q.layers);
      RegDescQam:    rd_data_o = AxilDataW'(stage_q.qam);
      RegDescNvar:   rd_data_o = AxilDataW'(stage_q.nvar);
      RegDescList:   rd_data_o = AxilDataW'(stage_q.list);
      RegDescSparse: rd_data_o = AxilDataW'(stage_q.sparse);
      RegDescBudget: rd_data_o = AxilDataW'(stage_q.budget);
      RegSubmit:     rd_data_o = '0;
      RegNextTag:    rd_data_o = AxilDataW'(next_tag_i);
      RegQueue: begin
        rd_data_o = AxilDataW'(queue_count_i);
        rd_data_o[8] = queue_count_i == QueueCountW'(QueueDepth);
      end
      RegDoneCount:  rd_data_o = done_count_q;
      RegLastDone:   rd_data_o = {last_done_q.valid, 19'd0, last_done_q.fault, last_done_q.tag};
      RegLastFault:  rd_data_o = {last_fault_q.valid, 19'd0, last_fault_q.fault, last_fault_q.tag};
      RegCtxHeld:    rd_data_o = AxilDataW'(ctx_held_i);
      RegDescFlags:  rd_data_o = AxilDataW'(stage_q.apri);
      RegIrqStatus:  rd_data_o = AxilDataW'(irq_status_q);
      RegIrqEnable:  rd_data_o = AxilDataW'(irq_enable_q);
      default: begin
        if (counter_hit) begin
          rd_data_o = counter_q[counter_index];
        end else begin
          hit_o = 1'b0;
        end
      end
    endcase
  end

  assign submit_hit_o = word_offset == RegSubmit;
  assign desc_o       = stage_q;
  assign irq_o        = irq_q;

endmodule

package spt_ingress_pkg;

  import spt_pkg::*;

  // verilator lint_off UNUSEDPARAM
  // each stream module uses only its own sizes
  localparam int unsigned AntSlotW = $clog2(AntBufElems);
  localparam int unsigned AntOccW = AntSlotW + 1;
  localparam int unsigned ChanBeatW = 6;
  localparam int unsigned CountW = ElemCountW + 1;
  localparam int unsigned CreditW = VecFifoW + 1;
  localparam int unsigned ClosedCoverDepth = 8;
  localparam int unsigned ApriSlotW = $clog2(ApriBufElems);
  localparam int unsigned ApriOccW = ApriSlotW + 1;
  localparam int unsigned ApriBeatW = $clog2(ApriW / ApriDataW);
  localparam int unsigned RankW = 2;
  localparam int unsigned TrackWindow = 6;
  localparam int unsigned TrackCountW = $clog2(TrackWindow + 1);
  // verilator lint_on UNUSEDPARAM

  // job fields that the beat classification reads
  typedef struct packed {
    logic                      apri;
    logic [ElemCountW-1:0]     elems;
    logic [GroupCountW-1:0]    group;
    logic [LayerCountW-1:0]    layers;
    logic [MaxLayers-1:0][1:0] qam;
  } spt_ing_job_t;

  // job closed on one stream, waiting for its record write; rank counts the other streams that
  // had closed the job before this one
  typedef struct packed {
    spt_tenant_t       tenant;
    spt_tag_t          tag;
    spt_fault_e        fault;
    logic [RankW-1:0]  rank;
    logic [CountW-1:0] count;
  } spt_ing_rec_t;

  // stored part of a close record
  typedef struct packed {
    spt_fault_e        fault;
    logic [RankW-1:0]  rank;
    logic [CountW-1:0] count;
  } spt_ing_rec_data_t;

  // registered input beat, with the tenant's enable, reset and ready bit sampled at arrival
  typedef struct packed {
    spt_tenant_t tenant;
    spt_tag_t    tag;
    logic        last;
    logic        live;
    logic        room;
  } spt_ing_beat_t;

  // buffered antenna element
  typedef struct packed {
    logic                  apri;
    spt_tag_t              tag;
    logic [ElemCountW-1:0] index;
    logic                  last_of_group;
    logic                  last_of_job;
  } spt_ing_ant_meta_t;

  // front-end parser position per tenant
  typedef enum logic [1:0] {
    PhaseRecord = 2'd0,
    PhaseRow    = 2'd1,
    PhaseVector = 2'd2
  } spt_fe_phase_e;

  typedef struct packed {
    logic                  discard;
    spt_fe_phase_e         phase;
    logic [LayerW-1:0]     row;
    logic [ElemCountW-1:0] elem;
    logic [ElemCountW-1:0] elem_p1;
    logic [ElemCountW-1:0] group_p1;
  } spt_fe_state_t;

  // channel matrix completed, covering elements count_old to count_new - 1 of its job
  typedef struct packed {
    logic              apri;
    spt_tenant_t       tenant;
    spt_tag_t          tag;
    logic [CountW-1:0] count_old;
    logic [CountW-1:0] count_new;
  } spt_ing_cover_t;

  // buffered a-priori unit
  typedef struct packed {
    spt_tag_t              tag;
    logic [ElemCountW-1:0] index;
  } spt_ing_apri_meta_t;

  // tag check of a beat
  typedef struct packed {
    logic handle;
    logic cut;
    logic drop;
  } spt_ing_judge_t;

  // outcome of a handled beat on its unit and job
  typedef struct packed {
    logic       take;
    logic       overrun;
    logic       closing;
    spt_fault_e fault;
  } spt_ing_unit_t;

  // a is older than b within a window of 128 tags
  function automatic logic tag_older(spt_tag_t a, spt_tag_t b);
    spt_tag_t diff;
    diff = b - a;
    return diff != '0 && !diff[TagW-1];
  endfunction

  // other streams whose ingest position has passed the job
  function automatic logic [RankW-1:0] close_rank(spt_tag_t tag, spt_tag_t first_pos,
                                                  spt_tag_t second_pos, logic second_used);
    close_rank = RankW'(tag_older(tag, first_pos)) +
        RankW'(second_used && tag_older(tag, second_pos));
  endfunction

  // A beat of a disabled or reset tenant is dropped and counted. One whose tenant entered reset
  // after it arrived goes with the tenant's data, uncounted. live is enable and no reset at arrival.
  function automatic spt_ing_judge_t judge_beat(logic valid, logic live, logic flush, spt_tag_t tag,
                                                logic cur_valid, spt_tag_t cur_tag, logic nxt_valid,
                                                spt_tag_t nxt_tag);
    judge_beat = '0;
    if (valid && !live) begin
      judge_beat.drop = 1'b1;
    end else if (valid && !flush) begin
      if (cur_valid && tag == cur_tag) begin
        judge_beat.handle = 1'b1;
      end else if (cur_valid && nxt_valid && tag == nxt_tag) begin
        judge_beat.handle = 1'b1;
        judge_beat.cut = 1'b1;
      end else begin
        judge_beat.drop = 1'b1;
      end
    end
  endfunction

  // A first beat without room is dropped and closes the job as an overrun. The beat that completes
  // the job's last unit closes it, and TLAST on any other beat closes it early.
  function automatic spt_ing_unit_t unit_close(logic handle, logic first_beat, logic room,
                                               logic unit_done, logic job_done, logic last);
    unit_close = '{take: 1'b0, overrun: 1'b0, closing: 1'b0, fault: FaultNone};
    if (handle) begin
      if (first_beat && !room) begin
        unit_close.overrun = 1'b1;
        unit_close.closing = 1'b1;
        unit_close.fault   = FaultOverrun;
      end else begin
        unit_close.take = 1'b1;
        if (unit_done && job_done) begin
          unit_close.closing = 1'b1;
          unit_close.fault   = last ? FaultNone : FaultLateLast;
        end else if (last) begin
          unit_close.closing = 1'b1;
          unit_close.fault   = FaultEarlyLast;
        end
      end
    end
  endfunction

endpackage

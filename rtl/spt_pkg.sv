package spt_pkg;

  // block sizes
  localparam int unsigned NumTenants = 4;
  localparam int unsigned TenantW = 2;
  localparam int unsigned NumEngines = 16;
  localparam int unsigned EngineW = 4;
  localparam int unsigned NumContexts = 8;
  localparam int unsigned ContextW = 3;
  localparam int unsigned TotalContexts = NumEngines * NumContexts;
  localparam int unsigned NumPorts = 64;
  localparam int unsigned MaxLayers = 8;
  localparam int unsigned LayerW = 3;
  localparam int unsigned LayerCountW = 4;
  localparam int unsigned MaxLevels = 2 * MaxLayers;
  localparam int unsigned LevelW = 4;
  localparam int unsigned MaxBitsPerLayer = 8;
  localparam int unsigned MaxBits = MaxLayers * MaxBitsPerLayer;
  localparam int unsigned BitIndexW = 6;
  localparam int unsigned BitCountW = 7;
  localparam int unsigned MaxList = 16;
  localparam int unsigned ListCountW = 5;
  localparam int unsigned MaxSparse = 16;
  localparam int unsigned SparseW = 5;
  localparam int unsigned QrdRows = 72;

  // job bookkeeping
  localparam int unsigned TagW = 8;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned QueueSlotW = 6;
  localparam int unsigned QueueCountW = 7;
  localparam int unsigned ElemCountW = 16;
  localparam int unsigned GroupCountW = 16;
  localparam int unsigned BudgetW = 20;
  localparam int unsigned NvarW = 28;
  localparam int unsigned ClipW = 7;
  localparam int unsigned WeightW = 4;
  localparam int unsigned QuantumW = 16;
  localparam int unsigned CtxQuotaW = 8;
  localparam int unsigned DeficitW = 24;
  localparam int unsigned CounterW = 32;
  localparam int unsigned FaultCodeW = 4;

  // per-tenant buffers
  localparam int unsigned AntBufElems = 32;
  localparam int unsigned ChanBufMatrices = 2;
  localparam int unsigned QBuffers = 4;
  localparam int unsigned QBufW = 2;
  localparam int unsigned RSlots = 8;
  localparam int unsigned RSlotW = 3;
  localparam int unsigned VecFifoDepth = 64;
  localparam int unsigned VecFifoW = 6;
  localparam int unsigned RobDepth = 256;
  localparam int unsigned RobW = 8;
  localparam int unsigned RobBeats = 4;
  localparam int unsigned ElemInW = $clog2(AntBufElems + 1);

  // stream widths
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned AntDataW = 512;
  localparam int unsigned ChanDataW = 256;
  localparam int unsigned FeDataW = 256;
  localparam int unsigned LlrDataW = 128;
  localparam int unsigned LlrKeepW = LlrDataW / 8;
  localparam int unsigned InUserW = TenantW + TagW;
  localparam int unsigned OutUserW = TagW + 2;
  localparam int unsigned SlotDataW = 256;
  localparam int unsigned LoadWordsPerBeat = 2;
  localparam int unsigned LoadDataW = LoadWordsPerBeat * SlotDataW;
  localparam int unsigned LoadBeatW = 5;
  localparam int unsigned AntBeatsPerElem = 4;
  localparam int unsigned ChanBeatsPerColumn = 8;
  localparam int unsigned PortsPerAntBeat = 16;
  localparam int unsigned RowsPerChanBeat = 8;
  localparam int unsigned ApriDataW = 128;
  localparam int unsigned ApriKeepW = ApriDataW / 8;
  localparam int unsigned ApriBufElems = 32;

  // numeric formats (fraction bits in the names of the specification)
  localparam int unsigned SampleW = 16;
  localparam int unsigned QrdEntryW = 24;
  localparam int unsigned QrdNormW = 56;
  localparam int unsigned QW = 16;
  localparam int unsigned RW = 24;
  localparam int unsigned VecW = 24;
  localparam int unsigned SigmaW = 20;
  localparam int unsigned MetricW = 36;
  localparam int unsigned CenterMantW = 19;
  localparam int unsigned CenterExpW = 5;
  localparam int unsigned ResidualW = 26;
  localparam int unsigned InvMantW = 17;
  localparam int unsigned InvShiftW = 5;
  localparam int unsigned SymbolW = 5;
  localparam int unsigned LlrW = 8;
  localparam int unsigned ApriW = MaxBits * LlrW;
  localparam int unsigned ApriWords = ApriW / SlotDataW;
  localparam int unsigned ApriSumW = 10;

  // qam order per layer
  typedef enum logic [1:0] {
    QamQpsk = 2'd0,
    Qam16   = 2'd1,
    Qam64   = 2'd2,
    Qam256  = 2'd3
  } spt_qam_e;

  // job fault codes
  typedef enum logic [FaultCodeW-1:0] {
    FaultNone      = 4'd0,
    FaultElems     = 4'd1,
    FaultLayers    = 4'd2,
    FaultGroup     = 4'd3,
    FaultNvar      = 4'd4,
    FaultList      = 4'd5,
    FaultSparse    = 4'd6,
    FaultBudget    = 4'd7,
    FaultEarlyLast = 4'd8,
    FaultLateLast  = 4'd9,
    FaultOverrun   = 4'd10,
    FaultCut       = 4'd11,
    FaultFormat    = 4'd12
  } spt_fault_e;

  typedef logic [TenantW-1:0] spt_tenant_t;
  typedef logic [TagW-1:0] spt_tag_t;

  // elements of one tenant accepted at the input in one cycle
  typedef logic [ElemInW-1:0] spt_elems_t;

  typedef struct packed {
    logic signed [SampleW-1:0] im;
    logic signed [SampleW-1:0] re;
  } spt_cplx16_t;

  typedef struct packed {
    logic signed [RW-1:0] im;
    logic signed [RW-1:0] re;
  } spt_cplx24_t;

  // descriptor as staged in the tenant page
  typedef struct packed {
    logic                      apri;
    logic [ElemCountW-1:0]     elems;
    logic [GroupCountW-1:0]    group;
    logic [LayerCountW-1:0]    layers;
    logic [MaxLayers-1:0][1:0] qam;
    logic [NvarW-1:0]          nvar;
    logic [ListCountW-1:0]     list;
    logic [SparseW-1:0]        sparse;
    logic [BudgetW-1:0]        budget;
  } spt_desc_t;

  // queue entry: descriptor, snapshot and derived constants
  typedef struct packed {
    spt_desc_t            desc;
    logic [ClipW-1:0]     clip;
    logic [ClipW-1:0]     threshold;
    logic [BudgetW-1:0]   budget_eff;
    logic [MetricW-1:0]   clip_radius;
    logic [MetricW-1:0]   thr_radius;
    logic [InvMantW-1:0]  inv_mant;
    logic [InvShiftW-1:0] inv_shift;
    logic [SigmaW-1:0]    sigma;
    spt_fault_e           fault;
  } spt_job_t;

  // administrator configuration seen by the units
  typedef struct packed {
    logic [NumTenants-1:0]                tenant_en;
    logic [NumTenants-1:0]                tenant_flush;
    logic [NumTenants-1:0][WeightW-1:0]   weight;
    logic [NumTenants-1:0][CtxQuotaW-1:0] ctx_quota;
    logic [NumTenants-1:0][BudgetW-1:0]   budget_cap;
    logic [NumTenants-1:0][ClipW-1:0]     clip;
    logic [NumTenants-1:0][ClipW-1:0]     threshold;
    logic [QuantumW-1:0]                  quantum;
    logic [BudgetW-1:0]                   lend_limit;
  } spt_cfg_t;

  // job closed on both input streams
  typedef struct packed {
    spt_tenant_t         tenant;
    spt_tag_t            tag;
    logic [ElemCountW:0] accepted;
    spt_fault_e          fault;
  } spt_close_t;

  // element identity travelling with every element
  typedef struct packed {
    spt_tag_t              tag;
    logic [ElemCountW-1:0] index;
    logic                  last_of_job;
  } spt_elem_id_t;

  // element as handed from the ingress to the rotation
  typedef struct packed {
    logic                   apri;
    spt_elem_id_t           elem;
    logic [GroupCountW-1:0] group;
    logic                   last_of_group;
  } spt_ing_elem_t;

  // channel matrix waiting in the ingress
  typedef struct packed {
    spt_tag_t               tag;
    logic [GroupCountW-1:0] group;
  } spt_matrix_id_t;

  // per-level constants of one sorted layer
  typedef struct packed {
    logic [RW-1:0]          rd;
    logic [MetricW-1:0]     e;
    logic [MetricW-1:0]     g;
    logic [CenterMantW-1:0] csm;
    logic [CenterExpW-1:0]  csx;
  } spt_layer_const_t;

  // job part of the load header, also beat 0 of an R slot record
  typedef struct packed {
    logic                             apri;
    logic [NvarW-1:0]                 nvar;
    spt_tag_t                         tag;
    logic [LayerCountW-1:0]           layers;
    logic [MaxLayers-1:0][1:0]        qam;
    logic [MaxLayers-1:0][LayerW-1:0] perm;
    logic [ListCountW-1:0]            list;
    logic [SparseW-1:0]               sparse;
    logic [BudgetW-1:0]               budget;
    logic [ClipW-1:0]                 clip;
    logic [MetricW-1:0]               clip_radius;
    logic [MetricW-1:0]               thr_radius;
    logic [InvMantW-1:0]              inv_mant;
    logic [InvShiftW-1:0]             inv_shift;
  } spt_slot_hdr_t;

  // load bus header beat
  typedef struct packed {
    spt_tenant_t     tenant;
    spt_elem_id_t    elem;
    logic [RobW-1:0] rob;
    spt_slot_hdr_t   job;
  } spt_load_hdr_t;

  // R slot bookkeeping kept in flops by the store
  typedef struct packed {
    logic                   apri;
    spt_tag_t               tag;
    logic [LayerCountW-1:0] layers;
    logic [BudgetW-1:0]     budget;
    logic [BitCountW-1:0]   bits;
  } spt_slot_meta_t;

  // vector fifo entry
  typedef enum logic {
    VecKindVector  = 1'b0,
    VecKindRelease = 1'b1
  } spt_vec_kind_e;

  typedef struct packed {
    spt_vec_kind_e                    kind;
    logic [RSlotW-1:0]                slot;
    logic                             slot_last_use;
    spt_elem_id_t                     elem;
    logic [MaxLayers-1:0][2*VecW-1:0] vec;
  } spt_vec_entry_t;

  // Q buffer bookkeeping
  typedef struct packed {
    spt_tag_t               tag;
    logic [GroupCountW-1:0] group;
    logic [LayerCountW-1:0] layers;
    logic [RSlotW-1:0]      slot;
  } spt_qbuf_meta_t;

  // load bus beat
  typedef struct packed {
    logic [EngineW-1:0]   engine;
    logic [ContextW-1:0]  ctx;
    logic [LoadBeatW-1:0] beat;
    logic                 last;
    logic [LoadDataW-1:0] data;
  } spt_load_beat_t;

  // result bus beat
  typedef struct packed {
    spt_tenant_t         tenant;
    logic [RobW-1:0]     rob;
    logic [1:0]          beat;
    logic                last;
    logic [4:0]          bytes;
    spt_tag_t            tag;
    logic                last_of_job;
    logic                exhausted;
    logic [LlrDataW-1:0] data;
  } spt_result_beat_t;

  // qam helpers
  function automatic logic [3:0] qam_bits(spt_qam_e qam);
    unique case (qam)
      QamQpsk: qam_bits = 4'd2;
      Qam16:   qam_bits = 4'd4;
      Qam64:   qam_bits = 4'd6;
      default: qam_bits = 4'd8;
    endcase
  endfunction

  function automatic logic [3:0] qam_amax(spt_qam_e qam);
    unique case (qam)
      QamQpsk: qam_amax = 4'd1;
      Qam16:   qam_amax = 4'd3;
      Qam64:   qam_amax = 4'd7;
      default: qam_amax = 4'd15;
    endcase
  endfunction

  // amplitude scale round(2^16 / sqrt(2 (M - 1) / 3))
  function automatic logic [15:0] qam_scale(spt_qam_e qam);
    unique case (qam)
      QamQpsk: qam_scale = 16'd46341;
      Qam16:   qam_scale = 16'd20724;
      Qam64:   qam_scale = 16'd10112;
      default: qam_scale = 16'd5026;
    endcase
  endfunction

  // energy scale round(2^16 / (2 (M - 1) / 3))
  function automatic logic [15:0] qam_energy(spt_qam_e qam);
    unique case (qam)
      QamQpsk: qam_energy = 16'd32768;
      Qam16:   qam_energy = 16'd6554;
      Qam64:   qam_energy = 16'd1560;
      default: qam_energy = 16'd386;
    endcase
  endfunction

  // smallest legal group size per layer count
  function automatic logic [GroupCountW-1:0] min_group(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd1:    min_group = 16'd8;
      4'd2:    min_group = 16'd16;
      4'd3:    min_group = 16'd24;
      4'd4:    min_group = 16'd32;
      4'd5:    min_group = 16'd48;
      4'd6:    min_group = 16'd64;
      4'd7:    min_group = 16'd80;
      default: min_group = 16'd96;
    endcase
  endfunction

  // words of an R slot record: header, constants and Rs, so also the first vector word
  function automatic logic [LoadBeatW-1:0] slot_words(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd1:    slot_words = 5'd2;
      4'd2:    slot_words = 5'd3;
      4'd3:    slot_words = 5'd4;
      4'd4:    slot_words = 5'd5;
      4'd5:    slot_words = 5'd6;
      4'd6:    slot_words = 5'd7;
      4'd7:    slot_words = 5'd10;
      default: slot_words = 5'd11;
    endcase
  endfunction

  // 256-bit words of one element: header, constants, Rs and vector
  function automatic logic [LoadBeatW-1:0] load_words(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd1:    load_words = 5'd3;
      4'd2:    load_words = 5'd4;
      4'd3:    load_words = 5'd5;
      4'd4:    load_words = 5'd6;
      4'd5:    load_words = 5'd7;
      4'd6:    load_words = 5'd9;
      4'd7:    load_words = 5'd12;
      default: load_words = 5'd13;
    endcase
  endfunction

  // load bus beats of one element, two words a beat
  function automatic logic [LoadBeatW-1:0] load_beats(logic [LayerCountW-1:0] layers);
    unique case (layers)
      4'd1:    load_beats = 5'd2;
      4'd2:    load_beats = 5'd2;
      4'd3:    load_beats = 5'd3;
      4'd4:    load_beats = 5'd3;
      4'd5:    load_beats = 5'd4;
      4'd6:    load_beats = 5'd5;
      4'd7:    load_beats = 5'd6;
      default: load_beats = 5'd7;
    endcase
  endfunction

  // 256-bit a-priori words after the vector words of a flagged element
  function automatic logic [LoadBeatW-1:0] apri_words(logic [LayerCountW-1:0] layers, logic apri);
    apri_words = !apri ? '0 : layers > LayerCountW'(4) ? LoadBeatW'(2) : LoadBeatW'(1);
  endfunction

  // 256-bit words and load bus beats of one element, a-priori words included
  function automatic logic [LoadBeatW-1:0] elem_load_words(logic [LayerCountW-1:0] layers,
                                                           logic apri);
    elem_load_words = load_words(layers) + apri_words(layers, apri);
  endfunction

  function automatic logic [LoadBeatW-1:0] elem_load_beats(logic [LayerCountW-1:0] layers,
                                                           logic apri);
    logic [LoadBeatW-1:0] words;
    words = elem_load_words(layers, apri);
    elem_load_beats = (words >> 1) + LoadBeatW'(words[0]);
  endfunction

  // Q buffers of a tenant are used in turn
  function automatic logic [QBufW-1:0] next_qbuf(logic [QBufW-1:0] index);
    next_qbuf = index == QBufW'(QBuffers - 1) ? '0 : index + QBufW'(1);
  endfunction

endpackage

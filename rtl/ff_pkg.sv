package ff_pkg;

  // build configuration
  typedef enum logic {
    SinkFifo,
    SinkRing
  } sink_e;

  typedef struct packed {
    int unsigned num_cores;
    sink_e       sink;
    int unsigned fifo_records;
    int unsigned rob_depth;
    int unsigned ring_outstanding;
    int unsigned dup_entries;
  } ff_cfg_t;

  localparam ff_cfg_t CfgUe = '{
      num_cores: 1,
      sink: SinkFifo,
      fifo_records: 32,
      rob_depth: 8,
      ring_outstanding: 0,
      dup_entries: 16
  };
  localparam ff_cfg_t CfgUe2 = '{
      num_cores: 2,
      sink: SinkRing,
      fifo_records: 0,
      rob_depth: 8,
      ring_outstanding: 2,
      dup_entries: 16
  };

  localparam int unsigned MaxCores = 2;

  // code limits
  localparam int unsigned NMax = 512;
  localparam int unsigned LogNMax = 9;
  localparam int unsigned LogNMin = 7;
  localparam int unsigned KMax = 164;
  localparam int unsigned AMin = 12;
  localparam int unsigned AMax = 140;
  localparam int unsigned CrcLen = 24;
  localparam int unsigned CrcPlainBits = 8;
  localparam int unsigned RntiWidth = 16;

  localparam int unsigned BitIdxWidth = $clog2(NMax);
  localparam int unsigned LogNWidth = 4;
  localparam int unsigned KWidth = $clog2(KMax + 1);
  localparam int unsigned AWidth = 8;
  localparam int unsigned EWidth = 11;
  localparam int unsigned RoleWidth = 8;

  // soft values
  localparam int unsigned LlrInWidth = 6;
  localparam int unsigned LlrWidth = 8;
  localparam int unsigned MagWidth = LlrWidth - 1;
  localparam int signed LlrMax = 127;

  typedef logic signed [LlrInWidth-1:0] llr_in_t;
  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef logic [MagWidth-1:0] mag_t;

  // tables held by the register file
  localparam int unsigned NumRnti = 8;
  localparam int unsigned NumSizes = 4;
  localparam int unsigned NumCand = 64;
  localparam int unsigned MaxHyp = 64;
  localparam int unsigned MaxRetries = 8;
  localparam int unsigned RntiIdxWidth = $clog2(NumRnti);
  localparam int unsigned SizeIdxWidth = $clog2(NumSizes);
  localparam int unsigned CandIdxWidth = $clog2(NumCand);
  localparam int unsigned HypWidth = $clog2(MaxHyp);
  localparam int unsigned HypCountWidth = $clog2(NumCand * NumSizes + 1);
  localparam int unsigned RetryWidth = $clog2(MaxRetries + 2);
  localparam int unsigned LevelWidth = 5;
  localparam int unsigned CceWidth = 7;

  // stream and LLR banks
  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumCce = 96;
  localparam int unsigned CceLlrs = 108;
  localparam int unsigned BeatLlrs = 8;
  localparam int unsigned WordLlrs = 6;
  localparam int unsigned PairLlrs = 2 * WordLlrs;
  localparam int unsigned CcePairs = CceLlrs / PairLlrs;
  localparam int unsigned BankPairs = NumCce * CcePairs;
  localparam int unsigned BankAddrWidth = $clog2(BankPairs);
  localparam int unsigned BankReadLatency = 2;
  localparam int unsigned TdataWidth = BeatLlrs * LlrInWidth;

  // occasion timing
  localparam int unsigned CycleWidth = 20;
  localparam int unsigned OccWidth = 8;
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned LenWidth = 11;

  typedef logic [CycleWidth-1:0] cycle_t;

  // an abort takes effect this many cycles after the access cycle of its write
  localparam int unsigned AbortLatency = 2;

  // a reference to one occasion: an abort request, or the occasion that an abort may name
  typedef struct packed {
    logic                valid;
    logic [OccWidth-1:0] occasion;
  } ff_occ_ref_t;

  // core
  localparam int unsigned NumPe = 64;
  localparam int unsigned NumSets = 2;
  localparam int unsigned SetupCycles = 1;
  localparam int unsigned DrainCycles = 1;
  localparam int unsigned QuadLlrs = 4;
  localparam int unsigned NumQuads = NMax / QuadLlrs;
  localparam int unsigned QuadWidth = $clog2(NumQuads);
  localparam int unsigned WriteQuads = PairLlrs / QuadLlrs;

  // decoding modes
  typedef enum logic {
    ModeFlip = 1'b0,
    ModeList = 1'b1
  } mode_e;

  // list decoding: eight path slots, each on a group of eight elements after the first split
  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotIdxWidth = $clog2(NumSlots);
  localparam int unsigned SlotPe = NumPe / NumSlots;
  localparam int unsigned PmWidth = 16;
  localparam int unsigned SelectCycles = 2;

  typedef logic [PmWidth-1:0] pm_t;

  // early stop of a list attempt: a split stops it unless an unflagged path has a metric of at
  // most the bit index plus this offset
  localparam pm_t ListStopReset = pm_t'(32);

  // prep takes max(9 L, PrepFloorCycles) + PrepTailCycles cycles
  localparam int unsigned PrepFloorCycles = 64;
  localparam int unsigned PrepTailCycles = 8;

  // records
  localparam int unsigned RecordWords = 8;
  localparam int unsigned RecordBits = 32 * RecordWords;

  typedef enum logic [3:0] {
    StatusNone       = 4'd0,
    StatusFound      = 4'd1,
    StatusFailed     = 4'd2,
    StatusSkipped    = 4'd3,
    StatusRetriesCut = 4'd4,
    StatusAborted    = 4'd5,
    StatusInvalid    = 4'd6,
    StatusDuplicate  = 4'd7
  } status_e;

  typedef enum logic [1:0] {
    RmRepetition = 2'd0,
    RmPuncturing = 2'd1,
    RmShortening = 2'd2
  } rm_mode_e;

  typedef struct packed {
    logic [7:0] slot;
    logic [3:0] symbol;
  } ff_stamp_t;

  // record as it sits in memory: word w is bits 32w+31:32w
  typedef struct packed {
    logic [CycleWidth-1:0]   cycle;
    logic [AMax-1:0]         payload;
    logic [3:0]              rsvd_w2_hi;
    logic [3:0]              symbol;
    logic [7:0]              slot;
    logic [HypWidth-1:0]     kept_hyp;
    logic                    rsvd_w2_lo;
    logic [BitIdxWidth-1:0]  flip_bit;
    logic [6:0]              rsvd_w1;
    logic [BitIdxWidth-1:0]  stop_bit;
    logic [AWidth-1:0]       a;
    logic                    unchecked;
    logic [CceWidth-1:0]     start_cce;
    logic [LevelWidth-1:0]   level;
    logic [RntiIdxWidth-1:0] rnti_idx;
    logic [SizeIdxWidth-1:0] size_idx;
    logic [HypWidth-1:0]     hyp;
    logic [OccWidth-1:0]     occasion;
    logic [3:0]              attempts;
    status_e                 status;
  } ff_record_t;

  // bus structs, defaults for the tops' type parameters
  typedef struct packed {
    logic                  tvalid;
    logic [TdataWidth-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
  } ff_axis_req_t;

  typedef struct packed {logic tready;} ff_axis_rsp_t;

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbAddrWidth-1:0]   paddr;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0]                pprot;
  } ff_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } ff_apb_rsp_t;

  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned RecordBeats = RecordBits / AxiDataWidth;
  localparam int unsigned RecordBytesLog = $clog2(RecordBits / 8);

  // ring of records in memory
  localparam int unsigned RingPtrWidth = 16;
  localparam int unsigned RingLogSizeWidth = 4;
  localparam int unsigned RingLogSizeMin = 2;
  localparam int unsigned RingLogSizeMax = 12;

  typedef struct packed {
    logic [AxiAddrWidth-1:RecordBytesLog] base;
    logic [RingLogSizeWidth-1:0]          log_size;
    logic [RingPtrWidth-1:0]              rd_ptr;
    logic                                 halt;
  } ff_ring_cfg_t;

  typedef struct packed {
    logic [RingPtrWidth-1:0] wr_ptr;
    logic                    error;
    logic                    empty;
    logic                    bursts_idle;
  } ff_ring_status_t;

  typedef struct packed {
    logic                      aw_valid;
    logic [AxiIdWidth-1:0]     aw_id;
    logic [AxiAddrWidth-1:0]   aw_addr;
    logic [7:0]                aw_len;
    logic [2:0]                aw_size;
    logic [1:0]                aw_burst;
    logic [3:0]                aw_cache;
    logic [2:0]                aw_prot;
    logic                      w_valid;
    logic [AxiDataWidth-1:0]   w_data;
    logic [AxiDataWidth/8-1:0] w_strb;
    logic                      w_last;
    logic                      b_ready;
  } ff_axi_req_t;

  typedef struct packed {
    logic                  aw_ready;
    logic                  w_ready;
    logic                  b_valid;
    logic [AxiIdWidth-1:0] b_id;
    logic [1:0]            b_resp;
  } ff_axi_rsp_t;

  // working and shadow sets
  typedef struct packed {
    logic [LevelWidth-1:0] level;
    logic [CceWidth-1:0]   start_cce;
    logic [NumSizes-1:0]   size_mask;
  } ff_cand_t;

  typedef struct packed {
    logic              valid;
    logic [AWidth-1:0] a;
  } ff_size_t;

  typedef struct packed {
    logic                 enable;
    logic [RntiWidth-1:0] rnti;
  } ff_rnti_t;

  typedef struct packed {
    ff_cand_t [NumCand-1:0]  cand;
    ff_size_t [NumSizes-1:0] size;
    ff_rnti_t [NumRnti-1:0]  rnti;
    logic [RetryWidth-1:0]   retries;
    cycle_t                  deadline;
    mode_e                   mode;
    pm_t                     list_stop;
  } ff_set_t;

  // llr banks to scheduler
  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [OccWidth-1:0] occasion;
    logic [CceWidth-1:0] num_cce;
    ff_stamp_t           stamp;
  } ff_bank_info_t;

  typedef struct packed {
    logic                valid;
    logic                bank;
    logic [OccWidth-1:0] occasion;
  } ff_bank_release_t;

  typedef struct packed {
    logic                     valid;
    logic                     bank;
    logic [BankAddrWidth-1:0] addr;
  } ff_bank_rd_req_t;

  typedef llr_in_t [PairLlrs-1:0] ff_bank_rd_data_t;

  // hypothesis prep
  typedef struct packed {
    logic                  valid;
    logic                  core;
    logic                  set;
    logic                  bank;
    logic [CceWidth-1:0]   start_cce;
    logic [LevelWidth-1:0] level;
    logic [LogNWidth-1:0]  log_n;
    logic [EWidth-1:0]     e;
    logic [KWidth-1:0]     k;
    logic [AWidth-1:0]     a;
    rm_mode_e              mode;
    mode_e                 dec_mode;
  } ff_prep_req_t;

  // channel LLR writes, by rate-matching index n in quads of four
  typedef struct packed {
    logic                                 valid;
    logic                                 core;
    logic                                 set;
    logic                                 init;
    logic                                 accumulate;
    logic [WriteQuads-1:0]                quad_en;
    logic [WriteQuads-1:0][QuadWidth-1:0] quad;
    llr_t [PairLlrs-1:0]                  llr;
  } ff_chan_wr_t;

  typedef enum logic [1:0] {
    SetupFrozen = 2'd0,
    SetupSched  = 2'd1,
    SetupRole   = 2'd2,
    SetupParam  = 2'd3
  } setup_field_e;

  localparam int unsigned SetupDataWidth = 64;
  localparam int unsigned RolesPerWord = SetupDataWidth / RoleWidth;
  localparam int unsigned MaskWords = NMax / SetupDataWidth;
  localparam int unsigned RoleWords = (KMax + RolesPerWord - 1) / RolesPerWord;
  localparam int unsigned SetupIdxWidth = $clog2(RoleWords);

  typedef struct packed {
    logic                      valid;
    logic                      core;
    logic                      set;
    setup_field_e              field;
    logic [SetupIdxWidth-1:0]  index;
    logic [SetupDataWidth-1:0] data;
  } ff_setup_wr_t;

  typedef struct packed {
    logic [SetupDataWidth-LogNWidth-2*AWidth-CrcLen-LenWidth-2:0] rsvd;
    mode_e                                                        dec_mode;
    logic [LenWidth-1:0]                                          l_full;
    logic [CrcLen-1:0]                                            crc_ones;
    logic [AWidth-1:0]                                            a;
    logic [AWidth-1:0]                                            k;
    logic [LogNWidth-1:0]                                         log_n;
  } ff_setup_param_t;

  // attempts
  typedef struct packed {
    logic                  valid;
    logic                  set;
    logic [SeqWidth-1:0]   seq;
    logic [HypWidth-1:0]   hyp;
    logic [RetryWidth-1:0] retry;
  } ff_attempt_req_t;

  typedef struct packed {
    logic                    valid;
    logic [SeqWidth-1:0]     seq;
    logic                    pass;
    logic [RntiIdxWidth-1:0] rnti_idx;
    logic [BitIdxWidth-1:0]  stop_bit;
    logic [RetryWidth-1:0]   retry;
    logic [BitIdxWidth-1:0]  flip_bit;
    logic                    next_flip;
    logic [AMax-1:0]         payload;
  } ff_attempt_rsp_t;

  // record handoff to the sink
  typedef struct packed {
    logic       last;
    ff_record_t record;
  } ff_rec_t;

  // fifo window
  typedef struct packed {
    logic       valid;
    logic [2:0] word;
  } ff_win_req_t;

  typedef struct packed {
    logic        valid;
    logic        empty;
    logic [31:0] data;
  } ff_win_rsp_t;

  // observation points for the testbench's monitor
  typedef struct packed {
    logic                                  attempt_start;
    logic [HypWidth-1:0]                   hyp;
    logic [RetryWidth-1:0]                 retry;
    logic                                  decision;
    logic [BitIdxWidth-1:0]                bit_index;
    logic                                  bit_value;
    logic                                  bit_info;
    mag_t                                  magnitude;
    logic                                  attempt_stop;
    logic                                  pass;
    logic [BitIdxWidth-1:0]                stop_bit;
    logic                                  attempt_abort;
    logic                                  list_select;
    logic [NumSlots-1:0]                   slot_live;
    logic [NumSlots-1:0][SlotIdxWidth-1:0] slot_parent;
    logic [NumSlots-1:0]                   slot_bit;
    logic [NumSlots-1:0]                   slot_flag;
    pm_t [NumSlots-1:0]                    slot_pm;
  } ff_core_mon_t;

  typedef struct packed {
    logic                occ_start;
    logic [OccWidth-1:0] occasion;
    cycle_t              cycle;
    logic                prep_start;
    logic [HypWidth-1:0] prep_hyp;
    logic                record_write;
    logic [HypWidth-1:0] record_hyp;
    logic                retire;
    logic                occ_abort;
  } ff_sched_mon_t;

  typedef struct packed {
    ff_sched_mon_t               sched;
    ff_core_mon_t [MaxCores-1:0] core;
  } ff_mon_t;

  // code parameters of one hypothesis
  function automatic logic [LogNWidth-1:0] log_n_of_level(logic [LevelWidth-1:0] level);
    unique case (level)
      5'd1:    return LogNWidth'(7);
      5'd2:    return LogNWidth'(8);
      default: return LogNWidth'(9);
    endcase
  endfunction

  function automatic logic [EWidth-1:0] e_of_level(logic [LevelWidth-1:0] level);
    return EWidth'(CceLlrs) * EWidth'(level);
  endfunction

  function automatic logic level_ok(logic [LevelWidth-1:0] level);
    return level inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16};
  endfunction

  function automatic int unsigned prep_cycles(logic [LevelWidth-1:0] level);
    int unsigned reads;
    reads = CcePairs * int'(level);
    return (reads > PrepFloorCycles ? reads : PrepFloorCycles) + PrepTailCycles;
  endfunction

endpackage

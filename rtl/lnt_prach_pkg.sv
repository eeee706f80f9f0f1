// ============================================================================
// lnt_prach_pkg.sv : shared types and constants
// ============================================================================

package lnt_prach_pkg;

  // --------------------------------------------------------------------------
  // Build limits
  // --------------------------------------------------------------------------
  localparam int unsigned MaxStreams = 16;
  localparam int unsigned StreamW = 4;
  localparam int unsigned MaxSymbols = 12;
  localparam int unsigned SymbolW = 4;
  localparam int unsigned MaxGroups = 12;
  localparam int unsigned MaxRows = MaxStreams * MaxSymbols;
  localparam int unsigned RowW = 8;
  localparam int unsigned TagW = 8;
  localparam int unsigned SeqW = 16;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueIdxW = 4;
  localparam int unsigned MaxContexts = 4;
  localparam int unsigned ContextW = 2;
  localparam int unsigned RootSlots = QueueDepth + MaxContexts;
  localparam int unsigned RootSlotW = 5;
  localparam int unsigned QuotaW = QueueIdxW + 1;
  localparam int unsigned MaxRoots = 64;
  localparam int unsigned RootCountW = 7;
  localparam int unsigned RootW = 10;
  localparam int unsigned MaxPreambles = 64;
  localparam int unsigned PreambleW = 7;

  // Restricted cyclic-shift sets of LRA 839
  localparam int unsigned MaxZones = 18;
  localparam int unsigned ZoneW = 5;
  localparam int unsigned DuW = 9;
  localparam int unsigned MinRestrictedNcs = 15;
  localparam int unsigned GhostW = 3;

  // Beam-domain front end
  localparam int unsigned MaxPorts = 64;
  localparam int unsigned PortW = 6;
  localparam int unsigned PortsLog2W = 3;
  localparam int unsigned MaxPortsLog2 = 6;
  localparam int unsigned WeightSets = 2;
  localparam int unsigned WeightW = 32;
  localparam int unsigned BeamSelW = 4;
  localparam int unsigned WeightAddrW = 1 + PortW + BeamSelW;
  localparam int unsigned MaxPortRows = MaxPorts * MaxSymbols;

  // Inside the block an occasion is named by its queue entry, never by its
  // tag, because tags repeat across contexts
  typedef logic [QueueIdxW-1:0] entry_t;
  typedef logic [ContextW-1:0] context_t;

  // --------------------------------------------------------------------------
  // Sequence and transform sizes
  // --------------------------------------------------------------------------
  localparam int unsigned LraShort = 139;
  localparam int unsigned LraLong = 839;
  localparam int unsigned LraW = 10;
  localparam int unsigned RowBeatsShort = 36;
  localparam int unsigned RowBeatsLong = 216;
  localparam int unsigned BeatW = 8;
  localparam int unsigned NfftShort = 256;
  localparam int unsigned NfftLong = 1024;
  localparam int unsigned BinW = 10;
  localparam int unsigned PdpWordW = 8;
  localparam int unsigned KbarW = 5;
  localparam int unsigned KbarMaxShort = 5;
  localparam int unsigned KbarMaxLong = 25;
  localparam int unsigned SamplesPerBeat = 4;

  // --------------------------------------------------------------------------
  // Occasion buffer
  // --------------------------------------------------------------------------
  localparam int unsigned BankDepth = 432;
  localparam int unsigned BankAddrW = 9;
  localparam int unsigned WordW = 128;
  localparam int unsigned InSampleW = 16;
  localparam int unsigned MantW = 15;
  localparam int unsigned WordExpW = 5;
  localparam int unsigned InExpW = 4;

  // --------------------------------------------------------------------------
  // Arithmetic widths
  // --------------------------------------------------------------------------
  localparam int unsigned RddW = 16;
  localparam int unsigned RddExpW = 8;
  localparam int unsigned LoadW = 15;
  localparam int unsigned FactorW = 16;
  localparam int unsigned FactorExpW = 5;
  localparam int unsigned XfW = 18;
  // A profile bin sums at most 192 terms of at most 2^35
  localparam int unsigned PdpW = 43;
  localparam int unsigned ThresholdW = 16;
  localparam int unsigned WindowW = 4;
  localparam int unsigned TimingW = 20;
  localparam int unsigned PowerMantW = 24;
  localparam int unsigned PowerExpW = 6;
  localparam int unsigned CountW = 11;
  localparam int unsigned TimeoutW = 20;

  // --------------------------------------------------------------------------
  // Host interfaces
  // --------------------------------------------------------------------------
  localparam int unsigned ApbAddrW = 15;
  localparam int unsigned PageW = 3;
  localparam int unsigned PageOffsetW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxisDataW = 128;
  localparam int unsigned RecordW = 128;
  localparam int unsigned RingIdxW = 20;
  localparam int unsigned MinRingRecords = 66;
  localparam int unsigned MaxReportRecords = MaxPreambles + 1;

  // --------------------------------------------------------------------------
  // Stream sideband
  // --------------------------------------------------------------------------
  // port_high extends the stream field to a port index in beam mode
  typedef struct packed {
    context_t           ctx;
    logic [1:0]         port_high;
    logic [InExpW-1:0]  exponent;
    logic [TagW-1:0]    tag;
    logic [SymbolW-1:0] symbol;
    logic [StreamW-1:0] stream;
  } axis_user_t;

  localparam int unsigned AxisUserW = $bits(axis_user_t);

  typedef struct packed {
    logic signed [InSampleW-1:0] q;
    logic signed [InSampleW-1:0] i;
  } iq16_t;

  // --------------------------------------------------------------------------
  // Buffer word and bank access
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [MantW-1:0] q;
    logic signed [MantW-1:0] i;
  } iq15_t;

  typedef struct packed {
    logic [2:0]                         pad;
    logic [WordExpW-1:0]                exponent;
    iq15_t [SamplesPerBeat-1:0] sample;
  } buf_word_t;

  typedef struct packed {
    logic                 en;
    logic                 we;
    logic [BankAddrW-1:0] addr;
    buf_word_t            wdata;
  } buf_req_t;

  typedef logic [WordExpW-1:0] wexp_t;

  // Row exponent side table, written by the whitener and read by the correlator
  typedef struct packed {
    logic            we;
    logic [RowW-1:0] row;
    wexp_t           exponent;
  } rexp_wr_t;

  // --------------------------------------------------------------------------
  // Occasion configuration
  // --------------------------------------------------------------------------
  typedef enum logic [0:0] {
    LRA_139 = 1'b0,
    LRA_839 = 1'b1
  } lra_e;

  // Covariance source of an occasion
  typedef enum logic [0:0] {
    COV_SEQUENCE = 1'b0,
    COV_FREE     = 1'b1
  } cov_src_e;

  // Cyclic-shift set of an occasion
  typedef enum logic [1:0] {
    CS_UNRESTRICTED = 2'd0,
    CS_TYPE_A       = 2'd1,
    CS_TYPE_B       = 2'd2
  } cs_set_e;

  // seq is the header sequence number, counted per context. order numbers
  // the processing order and is written when the occasion enters it.
  typedef struct packed {
    entry_t                entry;
    context_t              ctx;
    logic [SeqW-1:0]       order;
    logic [SeqW-1:0]       seq;
    logic [TagW-1:0]       tag;
    lra_e                  lra;
    logic [KbarW-1:0]      kbar;
    logic [2:0]            streams_log2;
    logic [SymbolW-1:0]    symbols;
    logic [SymbolW-1:0]    ncoh;
    logic [SymbolW-1:0]    groups;
    logic [RootCountW-1:0] roots;
    logic [RootSlotW-1:0]  root_slot;
    logic [LraW-1:0]       ncs;
    logic [RootCountW-1:0] shifts;
    logic [PreambleW-1:0]  preambles;
    logic [ThresholdW-1:0] threshold;
    logic [LoadW-1:0]      load;
    logic [LoadW-1:0]      retry_load;
    logic [WindowW-1:0]    window;
    logic                  irc_bypass;
    cov_src_e              cov_src;
    cs_set_e               cs_set;
    logic [PortsLog2W-1:0] ports_log2;
    logic                  wset;
    logic [TimeoutW-1:0]   timeout;
  } occ_cfg_t;

  // --------------------------------------------------------------------------
  // Occasion status and flags
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_OK           = 4'd0,
    ST_MISSING_DATA = 4'd1,
    ST_ROW_LENGTH   = 4'd2,
    ST_ROW_RANGE    = 4'd3,
    ST_ROW_DUP      = 4'd4,
    ST_ROWS_MISSING = 4'd5,
    ST_OVERRUN      = 4'd6,
    ST_TRUNCATED    = 4'd7,
    ST_TIMEOUT      = 4'd8,
    ST_ABORTED      = 4'd9
  } occ_status_e;

  typedef struct packed {
    logic white_sat;
    logic roots_short;
    logic fallback;
    logic retry;
    logic irc_bypass;
    logic input_sat;
  } occ_flags_t;

  typedef logic [MaxStreams-1:0][WordExpW-1:0] stream_exp_t;

  // Result of one occasion at the ingress
  typedef struct packed {
    entry_t      entry;
    logic        half;
    occ_status_e status;
    logic [15:0] sat_count;
    stream_exp_t stream_exp;
  } ingress_done_t;

  // Context handed to a processing unit at its start
  typedef struct packed {
    occ_cfg_t    cfg;
    logic        half;
    stream_exp_t stream_exp;
    wexp_t       white_exp_max;
    logic        fallback;
  } occ_ctx_t;

  // --------------------------------------------------------------------------
  // Beam-domain front end
  // --------------------------------------------------------------------------
  // Occasion of the beam datapath, given at the first beat of a beam packet
  typedef struct packed {
    logic       half;
    logic [2:0] streams_log2;
    lra_e       lra;
    context_t   ctx;
    logic       wset;
  } beam_occ_t;

  // One port beat from the ingress to the beam datapath. row_start marks the
  // first beat of a row, so that the weights of its port are loaded. first
  // marks every beat of the first row of its symbol to arrive, which is
  // written without a read. fit holds the samples whose parts decide the fit
  // step, and track marks a word that sets the stream exponent.
  typedef struct packed {
    logic                      row_start;
    logic                      first;
    logic [PortW-1:0]          port;
    logic [SymbolW-1:0]        symbol;
    logic [BeatW-1:0]          beat;
    logic [InExpW-1:0]         exponent;
    logic [SamplesPerBeat-1:0] fit;
    logic                      track;
    logic [AxisDataW-1:0]      data;
  } beam_beat_t;

  // Weight register access, from the register file to the weight domain. A
  // refused write never reaches it.
  typedef struct packed {
    context_t              ctx;
    logic                  addr_we;
    logic                  data_we;
    logic                  data_re;
    logic [WeightSets-1:0] ready_set;
    logic [ApbDataW-1:0]   wdata;
    logic [3:0]            strb;
  } weight_req_t;

  // --------------------------------------------------------------------------
  // Matrix path streams
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [RddW-1:0] re;
    logic signed [RddW-1:0] im;
  } cplx16_t;

  // Normalized covariance, lower triangle in column order
  typedef struct packed {
    logic [StreamW-1:0]        row;
    logic [StreamW-1:0]        col;
    logic                      last;
    logic signed [RddExpW-1:0] exponent;
    cplx16_t                   value;
  } rdd_entry_t;

  // Factor entry: off-diagonal value is Q1.15 complex; on the diagonal
  // value.re holds the reciprocal mantissa and value.im the diagonal mantissa
  typedef struct packed {
    logic                  diag;
    logic [StreamW-1:0]    row;
    logic [StreamW-1:0]    col;
    logic                  last;
    logic [FactorExpW-1:0] exponent;
    cplx16_t               value;
  } factor_entry_t;

  typedef struct packed {
    logic retry;
    logic fallback;
    logic signed [RddExpW-1:0] rdd_exp;
  } factor_status_t;

  // One combined beat: four aligned subcarriers of every stream
  typedef struct packed {
    logic [SymbolW-1:0]        group;
    logic [BeatW-1:0]          beat;
    logic                      last;
    logic [SamplesPerBeat-1:0] in_sequence;
  } comb_meta_t;

  // --------------------------------------------------------------------------
  // Detection path streams
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [XfW-1:0] re;
    logic signed [XfW-1:0] im;
  } cplx18_t;

  typedef struct packed {
    entry_t                entry;
    logic [SeqW-1:0]       order;
    logic [RootCountW-1:0] root;
    logic [SymbolW-1:0]    group;
    logic [StreamW-1:0]    stream;
    logic                  lane1_valid;
    wexp_t                 exp_lane0;
    wexp_t                 exp_lane1;
    logic                  last_of_root;
    logic                  last_of_occasion;
  } xf_meta_t;

  // --------------------------------------------------------------------------
  // Shift plan of the restricted sets
  // --------------------------------------------------------------------------
  // Shift distance of a prepared root, from the generator to the planner
  typedef struct packed {
    logic [DuW-1:0] du;
    logic           negative;
  } root_du_t;

  // Zone count of a walked root, from the planner to the correlator. A root
  // with no zone is skipped, and last ends the walk after this root.
  typedef struct packed {
    logic [ZoneW-1:0] zones;
    logic             last;
  } root_plan_t;

  typedef enum logic [1:0] {
    PLAN_ROOT = 2'd0,
    PLAN_ZONE = 2'd1,
    PLAN_END  = 2'd2
  } plan_kind_e;

  // Plan items, from the planner to the detector, in walk order: one
  // PLAN_ROOT and its PLAN_ZONE items per correlated root, then one PLAN_END
  //   PLAN_ROOT: root, base (B_r), zones (Z_r), du, negative
  //   PLAN_ZONE: start (C_v), in ascending v
  //   PLAN_END:  base (preambles searched), roots (correlated roots), walk_short
  typedef struct packed {
    plan_kind_e            kind;
    entry_t                entry;
    logic [RootCountW-1:0] root;
    logic [RootCountW-1:0] roots;
    logic [PreambleW-1:0]  base;
    logic [ZoneW-1:0]      zones;
    logic [DuW-1:0]        du;
    logic                  negative;
    logic [LraW-1:0]       start;
    logic                  walk_short;
  } plan_item_t;

  // --------------------------------------------------------------------------
  // Detector jobs and report records
  // --------------------------------------------------------------------------
  typedef struct packed {
    occ_cfg_t                  cfg;
    occ_status_e               status;
    occ_flags_t                flags;
    logic [15:0]               sat_count;
    logic signed [RddExpW-1:0] rdd_exp;
    wexp_t                     white_exp_max;
  } det_job_t;

  typedef enum logic [3:0] {
    REC_HEADER    = 4'h1,
    REC_DETECTION = 4'h2
  } record_kind_e;

  typedef struct packed {
    logic [RecordW-1:0] data;
    logic               last;
  } record_t;

  // One record into the report store, at record index of the entry's report.
  // last marks the header, written after every detection record, which
  // completes the report.
  typedef struct packed {
    entry_t               entry;
    context_t             ctx;
    logic [PreambleW-1:0] index;
    logic [RecordW-1:0]   data;
    logic                 last;
  } store_rec_t;

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  // Report ring registers of one context, from the register file to the writer
  typedef struct packed {
    logic                enable;
    logic [RingIdxW-1:0] size;
    logic [RingIdxW-1:0] cons;
    logic                reload;
    logic                resume;
  } ring_cfg_t;

  // Writer state of one context, back to the register file
  typedef struct packed {
    logic [RingIdxW-1:0] prod;
    logic                reload_clears;
    logic                resume_clears;
    logic                ring_full;
    logic                halted;
    logic                busy;
    logic                bus_error;
    logic                report_done;
    occ_status_e         report_status;
  } ring_state_t;

  // Host commands of one context, decoded by the register file
  typedef struct packed {
    logic            push;
    logic            abort_req;
    logic [TagW-1:0] abort_tag;
    logic            reset;
  } ctx_cmd_t;

  // Queue state of one context, back to the register file
  typedef struct packed {
    logic                  push_done;
    logic [3:0]            push_reason;
    logic [QuotaW-1:0]     count;
    logic                  queue_full;
    logic                  abort_miss;
    logic                  discard;
    logic                  open;
    logic                  resetting;
    logic [WeightSets-1:0] weight_lock;
  } ctx_state_t;

  // Register of an APB transfer, decoded once for the global page and the
  // context pages
  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CAPS,
    REG_CTRL,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_IRQ_SUMMARY,
    REG_PUSH_RESULT,
    REG_QUOTA,
    REG_DESC0,
    REG_DESC1,
    REG_DESC2,
    REG_DESC3,
    REG_CFG,
    REG_TIMEOUT,
    REG_RING_BASE_LO,
    REG_RING_BASE_HI,
    REG_RING_SIZE,
    REG_RING_PROD,
    REG_RING_CONS,
    REG_DISCARDS,
    REG_WADDR,
    REG_WDATA,
    REG_WCMD,
    REG_WSTATUS,
    REG_WWRITTEN,
    REG_GATED,
    REG_ROOT
  } reg_sel_e;

  // --------------------------------------------------------------------------
  // Power domains
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    DOM_REGS    = 4'd0,
    DOM_DESC    = 4'd1,
    DOM_INGRESS = 4'd2,
    DOM_BUFFER  = 4'd3,
    DOM_COV     = 4'd4,
    DOM_CHOL    = 4'd5,
    DOM_WHITE   = 4'd6,
    DOM_CORR    = 4'd7,
    DOM_IFFT    = 4'd8,
    DOM_DET     = 4'd9,
    DOM_RPT     = 4'd10,
    DOM_BEAM    = 4'd11,
    DOM_WEIGHT  = 4'd12
  } domain_e;

  localparam int unsigned NumDomains = 13;

  typedef logic [NumDomains-1:0] domain_mask_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [BeatW-1:0] row_beats(lra_e lra);
    return (lra == LRA_839) ? BeatW'(RowBeatsLong) : BeatW'(RowBeatsShort);
  endfunction

  function automatic logic [LraW-1:0] lra_length(lra_e lra);
    return (lra == LRA_839) ? LraW'(LraLong) : LraW'(LraShort);
  endfunction

  // First record of the report store slot of an entry, entry x 65 as entry x 64
  // plus entry
  localparam int unsigned ReportStoreAddrW = $clog2(QueueDepth * MaxReportRecords);

  function automatic logic [ReportStoreAddrW-1:0] report_slot_base(entry_t entry);
    return ReportStoreAddrW'({entry, 6'b0}) + ReportStoreAddrW'(entry);
  endfunction

  // Serial order of occasion sequence numbers, modulo 2^SeqW
  function automatic logic seq_after(logic [SeqW-1:0] later, logic [SeqW-1:0] earlier);
    logic [SeqW-1:0] ahead;
    ahead = later - earlier;
    return (ahead != '0) && !ahead[SeqW-1];
  endfunction

endpackage

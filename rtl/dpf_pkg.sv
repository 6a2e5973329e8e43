// ============================================================================
// dpf_pkg.sv : Downpour-PF configuration, types and formats
// ============================================================================

// Verible of this release flattens the aligned parameter, struct and literal
// columns of this file, so it is kept out of the formatter
// verilog_format: off

package dpf_pkg;

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  localparam int unsigned PhysAddrWidth   = 46;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth   = PhysAddrWidth - LineOffsetWidth;
  localparam int unsigned AsidWidth       = 16;
  localparam int unsigned VmidWidth       = 16;
  localparam int unsigned SeqWidth        = 48;
  localparam int unsigned TagWidth        = 32;
  localparam int unsigned SlotWidth       = 4;
  localparam int unsigned SlotsPerLine    = 12;
  localparam int unsigned LineWidth       = 512;
  localparam int unsigned LineBytes       = LineWidth / 8;

  localparam int unsigned MaxCores        = 16;
  localparam int unsigned CoreIdWidth     = 4;
  localparam int unsigned MaxStreams      = 64;
  localparam int unsigned StreamIdWidth   = 6;
  localparam int unsigned GenWidth        = 2;
  localparam int unsigned MaxPbufLines    = 64;
  localparam int unsigned PbufIdxWidth    = 6;
  localparam int unsigned MaxInflight     = 128;
  localparam int unsigned InflightIdxWidth = 7;
  localparam int unsigned NumLlcPorts     = 2;

  localparam int unsigned LookaheadWidth  = 5;
  localparam int unsigned LookaheadMax    = 16;
  localparam int unsigned SampleExpWidth  = 3;
  localparam int unsigned KillThreshWidth = 4;
  localparam int unsigned RingLog2Width   = 5;
  localparam int unsigned RingLog2Min     = 6;
  localparam int unsigned RingLog2Max     = 24;
  localparam int unsigned TableLog2Width  = 5;

  localparam int unsigned HashWidth       = 24;
  localparam int unsigned IndexWays       = 8;
  localparam int unsigned IndexBanks      = 4;
  localparam int unsigned LruAgeWidth     = 3;
  localparam int unsigned SuccCountWidth  = 2;
  localparam int unsigned IndexHoldCycles = 8;
  localparam int unsigned QueueAgeCycles  = 192;

  localparam int unsigned UpdLanes        = 4;
  localparam int unsigned TrigLanes       = 2;
  localparam int unsigned StreamQueueMatch = 4;
  localparam int unsigned StreamRetained  = 4;
  localparam int unsigned StreamLookups   = 8;
  localparam int unsigned HistReadBound   = 80;
  localparam int unsigned HistPathCycles  = 16;
  localparam int unsigned HistAheadWait   = 32;
  localparam int unsigned PbufEventLanes  = 6;
  localparam int unsigned PbufProbes      = 3;
  localparam int unsigned StreamAllocLanes = 3;
  localparam int unsigned HistSlotWidth   = 2;

  // AXI4 metadata manager
  localparam int unsigned AxiAddrWidth    = PhysAddrWidth;
  localparam int unsigned AxiDataWidth    = 256;
  localparam int unsigned AxiStrbWidth    = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth      = 5;
  localparam int unsigned AxiBeatsPerLine = LineWidth / AxiDataWidth;
  localparam int unsigned AxiBucketBeats  = 8;

  // APB4 registers
  localparam int unsigned ApbAddrWidth    = 16;
  localparam int unsigned ApbDataWidth    = 32;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NumCores;
    int unsigned NumStreams;
    int unsigned PbufLines;
    int unsigned IndexEntries;
    int unsigned InflightMax;
    int unsigned AxiReadIds;
    int unsigned AxiWriteIds;
    int unsigned AxiIndexReadIds;
    int unsigned AxiIndexWriteIds;
    int unsigned LlcCredits;
    int unsigned RecFifoDepth;
    int unsigned WriteQueueLines;
    int unsigned HistAnswerDepth;
    int unsigned StreamQueueDepth;
    int unsigned UpdQueueDepth;
    int unsigned IflEntries;
    int unsigned FilterSets;
    int unsigned FilterWays;
    int unsigned FilterTagWidth;
  } dpf_cfg_t;

  localparam dpf_cfg_t DefaultCfg = '{
    NumCores:         16,
    NumStreams:       64,
    PbufLines:        32,
    IndexEntries:     8192,
    InflightMax:      128,
    AxiReadIds:       32,
    AxiWriteIds:      16,
    AxiIndexReadIds:  8,
    AxiIndexWriteIds: 2,
    LlcCredits:       64,
    RecFifoDepth:     8,
    WriteQueueLines:  112,
    HistAnswerDepth:  4,
    StreamQueueDepth: 36,
    UpdQueueDepth:    16,
    IflEntries:       8,
    FilterSets:       64,
    FilterWays:       4,
    FilterTagWidth:   14
  };

  // Smallest build, also for layout
  localparam dpf_cfg_t SmallCfg = '{
    NumCores:         4,
    NumStreams:       16,
    PbufLines:        16,
    IndexEntries:     2048,
    InflightMax:      128,
    AxiReadIds:       32,
    AxiWriteIds:      16,
    AxiIndexReadIds:  8,
    AxiIndexWriteIds: 2,
    LlcCredits:       64,
    RecFifoDepth:     8,
    WriteQueueLines:  112,
    HistAnswerDepth:  4,
    StreamQueueDepth: 36,
    UpdQueueDepth:    16,
    IflEntries:       8,
    FilterSets:       64,
    FilterWays:       4,
    FilterTagWidth:   14
  };

  // Eight cores, four contexts each
  localparam dpf_cfg_t MidCfg = '{
    NumCores:         8,
    NumStreams:       32,
    PbufLines:        64,
    IndexEntries:     4096,
    InflightMax:      128,
    AxiReadIds:       32,
    AxiWriteIds:      16,
    AxiIndexReadIds:  8,
    AxiIndexWriteIds: 2,
    LlcCredits:       64,
    RecFifoDepth:     8,
    WriteQueueLines:  112,
    HistAnswerDepth:  4,
    StreamQueueDepth: 36,
    UpdQueueDepth:    16,
    IflEntries:       8,
    FilterSets:       64,
    FilterWays:       4,
    FilterTagWidth:   14
  };

  // Sixteen cores, one context each
  localparam dpf_cfg_t WideCfg = '{
    NumCores:         16,
    NumStreams:       16,
    PbufLines:        16,
    IndexEntries:     2048,
    InflightMax:      128,
    AxiReadIds:       32,
    AxiWriteIds:      16,
    AxiIndexReadIds:  8,
    AxiIndexWriteIds: 2,
    LlcCredits:       64,
    RecFifoDepth:     8,
    WriteQueueLines:  112,
    HistAnswerDepth:  4,
    StreamQueueDepth: 36,
    UpdQueueDepth:    16,
    IflEntries:       8,
    FilterSets:       64,
    FilterWays:       4,
    FilterTagWidth:   14
  };

  // ==========================================================================
  // Derived sizes
  // ==========================================================================

  function automatic int unsigned streams_per_core(dpf_cfg_t cfg);
    return cfg.NumStreams / cfg.NumCores;
  endfunction

  function automatic int unsigned index_sets(dpf_cfg_t cfg);
    return cfg.IndexEntries / IndexWays;
  endfunction

  function automatic int unsigned index_set_width(dpf_cfg_t cfg);
    return $clog2(cfg.IndexEntries / IndexWays);
  endfunction

  // Rows of one array
  function automatic int unsigned index_rows(dpf_cfg_t cfg);
    return cfg.IndexEntries / IndexWays / (IndexBanks * 2);
  endfunction

  function automatic int unsigned pbuf_bank_lines(dpf_cfg_t cfg);
    return cfg.PbufLines / 2;
  endfunction

  // ==========================================================================
  // Basic types
  // ==========================================================================

  typedef logic [PhysAddrWidth-1:0]    phys_addr_t;
  typedef logic [LineAddrWidth-1:0]    line_addr_t;
  typedef logic [AsidWidth-1:0]        asid_t;
  typedef logic [VmidWidth-1:0]        vmid_t;
  typedef logic [SeqWidth-1:0]         seq_t;
  typedef logic [TagWidth-1:0]         hist_tag_t;
  typedef logic [SlotWidth-1:0]        slot_t;
  typedef logic [CoreIdWidth-1:0]      core_id_t;
  typedef logic [MaxCores-1:0]         core_mask_t;
  typedef logic [StreamIdWidth-1:0]    stream_id_t;
  typedef logic [GenWidth-1:0]         gen_t;
  typedef logic [HistSlotWidth-1:0]    hist_slot_t;
  typedef logic [PbufIdxWidth-1:0]     pbuf_idx_t;
  typedef logic [InflightIdxWidth-1:0] inflight_idx_t;
  typedef logic [LineWidth-1:0]        line_data_t;
  typedef logic [HashWidth-1:0]        hash_t;
  typedef logic [LookaheadWidth-1:0]   lookahead_t;
  typedef logic [SampleExpWidth-1:0]   sample_exp_t;
  typedef logic [RingLog2Width-1:0]    ring_log2_t;

  // 4 KB aligned page base
  typedef logic [PhysAddrWidth-13:0]   page_base_t;

  // Reserved slot values, never recorded as line addresses
  localparam line_addr_t EmptySlot = '1;
  localparam line_addr_t MarkSlot  = {{(LineAddrWidth - 1) {1'b1}}, 1'b0};

  // ==========================================================================
  // History formats
  // ==========================================================================

  // History line in memory
  typedef struct packed {
    hist_tag_t                          tag;
    line_addr_t [SlotsPerLine-1:0]      slot;
  } hist_line_t;

  // Names exactly one recorded miss
  typedef struct packed {
    core_id_t core;
    seq_t     seq;
    slot_t    slot;
  } hist_ptr_t;

  // ==========================================================================
  // Index formats
  // ==========================================================================

  // On-chip entry, age in flops
  typedef struct packed {
    logic                       valid;
    logic                       dirty;
    line_addr_t                 addr;
    asid_t                      asid;
    vmid_t                      vmid;
    hist_ptr_t                  ptr;
    logic [SuccCountWidth-1:0]  succ_count;
    line_addr_t                 succ0;
    line_addr_t                 succ1;
  } idx_entry_t;

  // In-memory entry, one AXI beat
  typedef struct packed {
    logic [41:0]                pad;
    logic [LruAgeWidth-1:0]     age;
    line_addr_t                 succ1;
    line_addr_t                 succ0;
    logic [SuccCountWidth-1:0]  succ_count;
    hist_ptr_t                  ptr;
    vmid_t                      vmid;
    asid_t                      asid;
    line_addr_t                 addr;
    logic                       valid;
  } idx_mem_entry_t;

  // Line address hash
  function automatic hash_t line_hash(line_addr_t addr);
    return addr[23:0] ^ {addr[39:24], addr[39:32]};
  endfunction

  // ==========================================================================
  // Enumerations
  // ==========================================================================

  typedef enum logic [1:0] {
    RecOff    = 2'd0,
    RecAlways = 2'd1,
    RecHinted = 2'd2
  } rec_mode_e;

  typedef enum logic [1:0] {
    HistOk        = 2'd0,
    HistStale     = 2'd1,
    HistError     = 2'd2,
    HistUnwritten = 2'd3
  } hist_status_e;

  // Events ending a prefetch
  typedef enum logic [2:0] {
    EvUsed     = 3'd0,
    EvLate     = 3'd1,
    EvEvicted  = 3'd2,
    EvSnooped  = 3'd3,
    EvPoisoned = 3'd4,
    EvDropped  = 3'd5
  } pf_event_e;

  // Metadata error kinds, {index traffic, write, DECERR}
  typedef enum logic [2:0] {
    ErrHistReadSlv  = 3'b000,
    ErrHistReadDec  = 3'b001,
    ErrHistWriteSlv = 3'b010,
    ErrHistWriteDec = 3'b011,
    ErrIdxReadSlv   = 3'b100,
    ErrIdxReadDec   = 3'b101,
    ErrIdxWriteSlv  = 3'b110,
    ErrIdxWriteDec  = 3'b111
  } err_kind_e;

  // Operation whose metadata transaction failed
  typedef enum logic [1:0] {
    ErrSrcHistory = 2'd0,
    ErrSrcFill    = 2'd1,
    ErrSrcVictim  = 2'd2,
    ErrSrcWalk    = 2'd3
  } err_src_e;

  typedef enum logic [2:0] {
    MaintNone      = 3'd0,
    MaintInvAll    = 3'd1,
    MaintFlushAsid = 3'd2,
    MaintFlushVmid = 3'd3,
    MaintFlushBoth = 3'd4,
    MaintDrain     = 3'd5
  } maint_op_e;

  // ==========================================================================
  // Top-level port structs
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
  } lookup_req_t;

  typedef struct packed {
    logic       valid;
    logic       hit;
    line_data_t data;
  } lookup_rsp_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
  } retire_req_t;

  typedef struct packed {
    logic valid;
    logic is_end;
  } hint_req_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    core_mask_t core_mask;
  } snoop_req_t;

  typedef struct packed {
    logic          valid;
    line_addr_t    addr;
    core_id_t      core;
    inflight_idx_t id;
  } llc_req_t;

  typedef struct packed {
    logic          credit;
    logic          valid;
    inflight_idx_t id;
    logic          poison;
    line_data_t    data;
  } llc_rsp_t;

  // AXI4 channels
  typedef logic [AxiIdWidth-1:0]   axi_id_t;
  typedef logic [AxiAddrWidth-1:0] axi_addr_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;
  typedef logic [7:0]              axi_len_t;
  typedef logic [1:0]              axi_resp_t;

  localparam axi_resp_t AxiRespOkay   = 2'b00;
  localparam axi_resp_t AxiRespExOkay = 2'b01;
  localparam axi_resp_t AxiRespSlvErr = 2'b10;
  localparam axi_resp_t AxiRespDecErr = 2'b11;

  typedef struct packed {
    axi_id_t   id;
    axi_addr_t addr;
    axi_len_t  len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  // Address beat of every read and write: INCR of 32-byte beats, normal
  // non-cacheable bufferable, unprivileged secure data
  localparam logic [2:0] AxiSize32     = 3'd5;
  localparam logic [1:0] AxiBurstIncr  = 2'b01;
  localparam logic [3:0] AxiCacheValue = 4'b0011;
  localparam logic [2:0] AxiProtValue  = 3'b000;

  function automatic axi_ax_t axi_ax_beat(axi_id_t id, axi_addr_t addr, axi_len_t len);
    axi_ax_t beat;
    beat.id    = id;
    beat.addr  = addr;
    beat.len   = len;
    beat.size  = AxiSize32;
    beat.burst = AxiBurstIncr;
    beat.cache = AxiCacheValue;
    beat.prot  = AxiProtValue;
    return beat;
  endfunction

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_t resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t   id;
    axi_data_t data;
    axi_resp_t resp;
    logic      last;
  } axi_r_t;

  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } apb_rsp_t;

  // ==========================================================================
  // Recording path
  // ==========================================================================

  // mark: a region-end mark follows this record in the history
  typedef struct packed {
    logic       mark;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
  } rec_entry_t;

  // Record two back, with the records after it up to a region-end mark.
  // Successors past succ_count are zero.
  typedef struct packed {
    logic                      valid;
    core_id_t                  core;
    line_addr_t                addr;
    asid_t                     asid;
    vmid_t                     vmid;
    hist_ptr_t                 ptr;
    logic [SuccCountWidth-1:0] succ_count;
    line_addr_t                succ0;
    line_addr_t                succ1;
  } upd_cand_t;

  // History read token
  typedef struct packed {
    logic       valid;
    core_id_t   core;
    seq_t       seq;
    stream_id_t stream;
    gen_t       gen;
    hist_slot_t slot;
  } hist_req_t;

  typedef struct packed {
    logic         valid;
    stream_id_t   stream;
    gen_t         gen;
    hist_slot_t   slot;
    seq_t         seq;
    hist_status_e status;
    logic         from_mem;
    logic [3:0]   filled;
    hist_line_t   line;
  } hist_rsp_t;

  // ==========================================================================
  // Metadata interface
  // ==========================================================================

  typedef logic [4:0] mif_tag_t;

  typedef struct packed {
    phys_addr_t addr;
    axi_len_t   len;
    mif_tag_t   tag;
    core_id_t   core;
  } mif_req_t;

  typedef struct packed {
    mif_tag_t  tag;
    axi_data_t data;
    logic      last;
    logic      err;
  } mif_rdata_t;

  typedef struct packed {
    axi_data_t data;
    logic      last;
  } mif_wdata_t;

  // Queued request, ID allocated
  typedef struct packed {
    axi_id_t    id;
    phys_addr_t addr;
    axi_len_t   len;
  } mif_queued_t;

  typedef struct packed {
    mif_tag_t tag;
    logic     err;
  } mif_wrsp_t;

  typedef struct packed {
    logic       valid;
    core_id_t   core;
    phys_addr_t addr;
    err_kind_e  kind;
    err_src_e   src;
  } mif_err_t;

  // Index fill miss operation
  typedef enum logic [1:0] {
    IflOpFill   = 2'd0,
    IflOpVictim = 2'd1,
    IflOpScan   = 2'd2,
    IflOpZero   = 2'd3
  } ifl_op_e;

  // Tag of index-table traffic, the source above the miss entry
  localparam int unsigned IflTagEntryWidth = $bits(mif_tag_t) - $bits(err_src_e);

  typedef struct packed {
    err_src_e                    src;
    logic [IflTagEntryWidth-1:0] entry;
  } ifl_tag_t;

  // ==========================================================================
  // Index path
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
  } trig_req_t;

  typedef struct packed {
    logic       valid;
    core_id_t   core;
    logic       port;
  } rsv_req_t;

  // Trigger cycle 3 result
  typedef struct packed {
    logic       valid;
    logic       hit;
    core_id_t   core;
    logic       port;
    idx_entry_t entry;
  } trig_rsp_t;

  typedef struct packed {
    logic       valid;
    core_id_t   core;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
  } fill_req_t;

  typedef struct packed {
    logic       valid;
    core_id_t   core;
    idx_entry_t entry;
  } idx_install_t;

  typedef struct packed {
    logic       valid;
    idx_entry_t entry;
  } idx_victim_t;

  // Stream start after a bucket fill, outside the first-prefetch bound
  typedef struct packed {
    logic       valid;
    core_id_t   core;
    idx_entry_t entry;
  } stream_start_t;

  // ==========================================================================
  // Prefetch path
  // ==========================================================================

  // Lookup in trigger cycle 1. The bank flags are driven in every cycle,
  // whatever the valid bit, and mark the banks that hold an invalid line.
  typedef struct packed {
    logic                   valid;
    line_addr_t             addr;
    asid_t                  asid;
    vmid_t                  vmid;
    logic                   hit;
    logic                   pending;
    logic [NumLlcPorts-1:0] bank_free;
  } pbuf_lookup_t;

  typedef struct packed {
    logic       valid;
    logic       issue;
    core_id_t   core;
    logic       port;
    line_addr_t addr;
    stream_id_t stream;
    gen_t       gen;
  } head_cand_t;

  typedef struct packed {
    logic       valid;
    line_addr_t addr;
    stream_id_t stream;
    gen_t       gen;
  } pf_cand_t;

  // Registered LLC request
  typedef struct packed {
    line_addr_t    addr;
    core_id_t      core;
    inflight_idx_t id;
    stream_id_t    stream;
    gen_t          gen;
  } pfq_issue_t;

  typedef struct packed {
    logic       valid;
    pf_event_e  kind;
    stream_id_t stream;
    gen_t       gen;
  } pf_event_t;

  typedef struct packed {
    logic       valid;
    stream_id_t stream;
  } stream_realloc_t;

  typedef struct packed {
    logic          valid;
    line_addr_t    addr;
    inflight_idx_t inflight;
    stream_id_t    stream;
    gen_t          gen;
  } pbuf_alloc_t;

  typedef struct packed {
    logic          valid;
    pbuf_idx_t     line;
    inflight_idx_t inflight;
    logic          poison;
    line_data_t    data;
  } pbuf_fill_t;

  // Fill of the arbiter without its data, which every core takes from one
  // bus per LLC port
  typedef struct packed {
    logic          valid;
    pbuf_idx_t     line;
    inflight_idx_t inflight;
    logic          poison;
  } pfq_fill_t;

  // ==========================================================================
  // Registers, maintenance and counters
  // ==========================================================================

  typedef struct packed {
    logic                                       enable;
    rec_mode_e [MaxCores-1:0]                   mode;
    logic [MaxCores-1:0]                        pf_enable;
    page_base_t [MaxCores-1:0]                  ring_base;
    ring_log2_t [MaxCores-1:0]                  ring_log2;
    page_base_t                                 table_base;
    logic [TableLog2Width-1:0]                  table_log2;
    logic                                       pin_lookahead;
    lookahead_t                                 lookahead;
    logic                                       pin_sample;
    sample_exp_t                                sample_exp;
    logic [KillThreshWidth-1:0]                 kill_threshold;
    logic [3:0]                                 used_hi_shift;
    logic [3:0]                                 used_lo_shift;
    logic [3:0]                                 late_hi_shift;
  } csr_cfg_t;

  typedef struct packed {
    logic                inv_all;
    logic                flush_start;
    logic                flush;
    logic                flush_use_asid;
    logic                flush_use_vmid;
    asid_t               flush_asid;
    vmid_t               flush_vmid;
    logic [MaxCores-1:0] drain;
    logic [MaxCores-1:0] ring_reset;
  } maint_t;

  typedef struct packed {
    logic records;
    logic dropped;
    logic duplicates;
    logic gated;
  } rec_cnt_t;

  // Every context of a core can be killed in one cycle
  localparam int unsigned StrKillCountWidth = $clog2(MaxStreams + 1);

  // Every allocation lane of a core and a held miss can be refused in one cycle
  localparam int unsigned StrRefusedWidth = $clog2(StreamAllocLanes + 2);

  typedef struct packed {
    logic                         triggers;
    logic [1:0]                   started;
    logic [StrKillCountWidth-1:0] killed;
    logic                         late;
    logic                         starved;
    logic [StrRefusedWidth-1:0]   refused;
  } str_cnt_t;

  typedef struct packed {
    logic [1:0] refused;
    logic [1:0] hits;
  } idx_core_cnt_t;

  typedef struct packed {
    logic [2:0] upd_sampled;
    logic [2:0] upd_dropped;
    logic [1:0] merges;
  } idx_cnt_t;

  typedef struct packed {
    logic [1:0] issued;
    logic [1:0] filt_inflight;
    logic [1:0] filt_held;
    logic [1:0] filt_recent;
    logic [1:0] filt_demand;
  } pfq_core_cnt_t;

  typedef struct packed {
    logic [1:0] used;
    logic [1:0] late;
    logic [1:0] evicted;
    logic [1:0] snooped;
    logic [1:0] poisoned;
  } pbuf_cnt_t;

  typedef struct packed {
    logic       fills;
    logic [1:0] fills_dropped;
    logic       victims_written;
    logic       victims_dropped;
  } ifl_cnt_t;

  typedef struct packed {
    logic [1:0] stray;
  } err_cnt_t;

  // Every core can drop its pending mark in one cycle
  localparam int unsigned MarkDropCountWidth = $clog2(MaxCores + 1);

  typedef struct packed {
    logic [MarkDropCountWidth-1:0] marks_dropped;
  } hwc_cnt_t;

endpackage

// verilog_format: on

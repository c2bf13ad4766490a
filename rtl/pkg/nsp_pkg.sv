// Novara-SPS shared definitions

package nsp_pkg;

  // Rows of 2,048-word macros across the near engine's eight tail banks and two pointer banks
  localparam int unsigned NearMacroDepth = 2048;
  localparam int unsigned NearTailRowWords = 8 * NearMacroDepth;
  localparam int unsigned NearPointerRowWords = 2 * NearMacroDepth;

  // Build maximums. The full build's near history holds the largest need of its three modes for
  // the band of the budgets, rounded up to whole macro rows, so a band that needs more does not fit.
`ifdef NSP_REDUCED
  localparam int unsigned MaxBeams = 4;
  localparam int unsigned MaxChannels = 1024;
  localparam int unsigned MaxBeamChannels = 4096;
  localparam int unsigned MaxDelay = 1024;
  localparam int unsigned NearLevel0Words = 1 << 15;
  localparam int unsigned NearLevel1Words = 3 << 13;
  localparam int unsigned NearLevel2Words = 3 << 13;
  localparam int unsigned NearLevel0Slots = 1 << 14;
  localparam int unsigned NearLevel1Slots = 3 << 12;
  localparam int unsigned NearLevel2Slots = 3 << 12;
`else
  localparam int unsigned MaxBeams = 256;
  localparam int unsigned MaxChannels = 16384;
  localparam int unsigned MaxBeamChannels = 262144;
  localparam int unsigned MaxDelay = 4096;
  localparam int unsigned NearLevel0Words = 102 * NearTailRowWords;
  localparam int unsigned NearLevel1Words = 79 * NearTailRowWords;
  localparam int unsigned NearLevel2Words = 79 * NearTailRowWords;
  localparam int unsigned NearLevel0Slots = 227 * NearPointerRowWords;
  localparam int unsigned NearLevel1Slots = 145 * NearPointerRowWords;
  localparam int unsigned NearLevel2Slots = 145 * NearPointerRowWords;
`endif

  // Fixed geometry
  localparam int unsigned NumLevels = 3;
  localparam int unsigned MinChannels = 64;
  localparam int unsigned MinDelay = 64;
  localparam int unsigned GroupChannels = 32;
  localparam int unsigned GrainSamples = 8;
  localparam int unsigned MaxSpan = 32;
  localparam int unsigned WindowSlots = 16;
  localparam int unsigned NearStages = 6;
  localparam int unsigned NearChannels = 64;
  localparam int unsigned MaxSweep = 4 * MaxDelay;
  localparam int unsigned MaxGroups = MaxChannels / GroupChannels;
  localparam int unsigned MaxStages = $clog2(MaxChannels);
  localparam int unsigned MaxFarStages = MaxStages - NearStages;
  localparam int unsigned MaxPlanEntries = MaxChannels;
  localparam int unsigned MaxBeamRows = (MaxBeams * MaxDelay < MaxBeamChannels) ?
      MaxBeams * MaxDelay : MaxBeamChannels;
  localparam int unsigned NumWidths = 9;
  localparam int unsigned NumEpochs = 4;

  // Field widths
  localparam int unsigned BeamW = $clog2(MaxBeams) > 0 ? $clog2(MaxBeams) : 1;
  localparam int unsigned BeamCountW = $clog2(MaxBeams + 1);
  localparam int unsigned ChannelW = $clog2(MaxChannels);
  localparam int unsigned GroupW = $clog2(MaxGroups);
  localparam int unsigned RowW = $clog2(MaxDelay);
  localparam int unsigned SweepW = $clog2(MaxSweep) + 1;
  localparam int unsigned PlanIndexW = $clog2(MaxPlanEntries);
  localparam int unsigned GrainW = 32;
  localparam int unsigned SeqW = 32;
  localparam int unsigned SampleTimeW = GrainW + 3;
  localparam int unsigned EpochW = $clog2(NumEpochs);
  localparam int unsigned LevelW = 2;
  localparam int unsigned WidthIndexW = 4;
  localparam int unsigned SpanIndexW = $clog2(MaxSpan);
  localparam int unsigned LevelSampleW = 3;
  localparam int unsigned RetireCountW = 8;

  // Sample formats
  localparam int unsigned RawW = 16;
  localparam int unsigned CleanW = 8;
  localparam int unsigned LadderW = 10;
  localparam int unsigned LadderWeightW = 3;
  localparam int unsigned RowSampleW = 16;
  localparam int unsigned CountW = 18;
  localparam int unsigned SnrW = 16;
  localparam int unsigned SnrFracW = 6;

  // Packet format
  localparam int unsigned AxisDataW = 256;
  localparam logic [7:0] PacketFormat = 8'h4E;
  localparam int unsigned BeatChannels = AxisDataW / RawW;

  // External memory
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiLenW = 8;
  // The reorder proof shrinks the tag pool to the reads that its environment keeps in flight, so
  // that a bounded run fills the whole pool
`ifdef NSP_PROOF_READ_TAGS
  localparam int unsigned ReadTags = `NSP_PROOF_READ_TAGS;
`else
  localparam int unsigned ReadTags = 64;
`endif
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatAddrW = AxiAddrW - $clog2(BeatBytes);
  localparam int unsigned GranuleW = 64;
  localparam int unsigned CheckW = 8;
  localparam int unsigned BeatGranules = 7;
  localparam int unsigned BeatDataW = BeatGranules * GranuleW;
  localparam int unsigned BeatWords = 24;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstW = $clog2(MaxBurstBeats + 1);

  // Control interface
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned DetailW = 16;
  localparam int unsigned FarShiftW = NumLevels * 8;
  localparam int unsigned PlanEntryW = 128;
  localparam int unsigned PlanBaseW = 22;
  localparam int unsigned PlanPointerW = 20;

  // Beam states
  typedef enum logic [2:0] {
    BeamOff        = 3'd0,
    BeamPrime      = 3'd1,
    BeamRun        = 3'd2,
    BeamQuarantine = 3'd3,
    BeamRejoin     = 3'd4
  } beam_state_e;

  // Packet span codes
  typedef enum logic [1:0] {
    Span8  = 2'd0,
    Span16 = 2'd1,
    Span32 = 2'd2
  } span_e;

  // Error reporting units
  typedef enum logic [3:0] {
    UnitIngest  = 4'd0,
    UnitRfi     = 4'd1,
    UnitLadder  = 4'd2,
    UnitNear    = 4'd3,
    UnitFar     = 4'd4,
    UnitMem     = 4'd5,
    UnitBoxcar  = 4'd6,
    UnitCluster = 4'd7,
    UnitCand    = 4'd8,
    UnitCtrl    = 4'd9
  } unit_e;

  // Error kinds
  typedef enum logic [4:0] {
    ErrCrc             = 5'd0,
    ErrHeader          = 5'd1,
    ErrLength          = 5'd2,
    ErrSeqJump         = 5'd3,
    ErrDuplicate       = 5'd4,
    ErrLate            = 5'd5,
    ErrGap             = 5'd6,
    ErrStall           = 5'd7,
    ErrCorrectable     = 5'd8,
    ErrUncorrectable   = 5'd9,
    ErrReadResponse    = 5'd10,
    ErrWriteResponse   = 5'd11,
    ErrRegion          = 5'd12,
    ErrRingWrite       = 5'd13,
    ErrCandOverflow    = 5'd14,
    ErrTriggerOverflow = 5'd15,
    ErrLogOverflow     = 5'd16,
    ErrPrefixRestart   = 5'd17,
    ErrScrubCorrectable   = 5'd18,
    ErrScrubUncorrectable = 5'd19
  } error_kind_e;

  // Memory clients
  typedef enum logic [1:0] {
    ClientFar    = 2'd0,
    ClientBoxcar = 2'd1,
    ClientCand   = 2'd2
  } mem_client_e;
  localparam int unsigned NumClients = 3;

  // Memory response status
  typedef enum logic [1:0] {
    MemOkay      = 2'd0,
    MemCorrected = 2'd1,
    MemPoison    = 2'd2
  } mem_status_e;

  // Work-item header
  typedef struct packed {
    logic [BeamW-1:0]  beam;
    logic [GrainW-1:0] grain;
    logic [LevelW-1:0] level;
    logic [EpochW-1:0] epoch;
    beam_state_e       state;
    logic [GrainW-1:0] prime_start;
    logic              flush;
  } item_header_t;

  // Error event
  typedef struct packed {
    error_kind_e        kind;
    unit_e              unit;
    logic [BeamW-1:0]   beam;
    logic [GrainW-1:0]  grain;
    logic [DetailW-1:0] detail;
  } error_event_t;

  // Ingest to RFI: one time sample of one channel group
  typedef struct packed {
    logic                               is_header;
    item_header_t                       header;
    logic [GroupW-1:0]                  group;
    logic [SpanIndexW-1:0] sample;
    logic                               present;
    logic [GroupChannels-1:0][RawW-1:0] power;
    logic                               last_group;
    logic                               last;
  } tile_beat_t;

  // RFI to ladder: one cleaned time sample of one channel group
  typedef struct packed {
    logic                                 is_header;
    item_header_t                         header;
    logic [GroupW-1:0]                    group;
    logic [SpanIndexW-1:0] sample;
    logic [GroupChannels-1:0]             weight;
    logic [GroupChannels-1:0][CleanW-1:0] value;
    logic                                 last_group;
    logic                                 last;
  } clean_beat_t;

  // Ladder to near engine: one level sample of one channel group
  typedef struct packed {
    logic                                        is_header;
    item_header_t                                header;
    logic [GroupW-1:0]                           group;
    logic [LevelSampleW-1:0] sample;
    logic [GroupChannels-1:0][LadderWeightW-1:0] weight;
    logic [GroupChannels-1:0][LadderW-1:0]       value;
    logic                                        last;
  } ladder_beat_t;

  // Near to far engine, and far to boxcar: one row of one item
  typedef struct packed {
    logic                                            is_header;
    item_header_t                                    header;
    logic [PlanIndexW-1:0]                           subband;
    logic [RowW-1:0]                                 row;
    logic [GrainSamples-1:0][RowSampleW-1:0] sample;
    logic [CountW-1:0]                               count;
    logic                                            last;
  } row_beat_t;

  // Boxcar to cluster: one hit, or an item boundary
  typedef struct packed {
    logic                            is_header;
    item_header_t                    header;
    logic [RowW-1:0]                 row;
    logic [LevelSampleW-1:0] sample;
    logic [WidthIndexW-1:0]          width;
    logic [SnrW-1:0]                 snr;
    logic                            last;
  } hit_beat_t;

  // Candidate from cluster to cand
  typedef struct packed {
    logic [BeamW-1:0]       beam;
    logic [LevelW-1:0]      level;
    logic [EpochW-1:0]      epoch;
    logic [SweepW-1:0]      sweep;
    logic [SampleTimeW-1:0] sample_time;
    logic [WidthIndexW-1:0] width;
    logic [SnrW-1:0]        snr;
    logic [SweepW-1:0]      sweep_low;
    logic [SweepW-1:0]      sweep_high;
    logic [SampleTimeW-1:0] time_low;
    logic [SampleTimeW-1:0] time_high;
    logic [15:0]            hits;
    logic                   forced;
    logic                   flushed;
  } candidate_t;

  // Event kinds on the trigger stream from cluster to cand
  typedef enum logic {
    TriggerHit      = 1'b0,
    TriggerProgress = 1'b1
  } trigger_kind_e;

  // Trigger stream event; a progress event carries the beam, epoch and first sample time of the
  // item that nsp_cluster takes, and zero in every other field
  typedef struct packed {
    trigger_kind_e kind;
    candidate_t    candidate;
  } trigger_event_t;

  // Trigger record at the trigger port
  typedef struct packed {
    logic [BeamW-1:0]       beam;
    logic [LevelW-1:0]      level;
    logic [SweepW-1:0]      sweep;
    logic [SampleTimeW-1:0] sample_time;
    logic [WidthIndexW-1:0] width;
    logic [SnrW-1:0]        snr;
    logic [SampleTimeW-1:0] dump_start;
    logic [SweepW:0]        dump_length;
  } trigger_t;
  localparam int unsigned TriggerW = $bits(trigger_t);

  // Memory request from a client
  typedef struct packed {
    mem_client_e          client;
    logic                 write;
    logic                 raw;
    logic                 search;
    logic                 stale;
    logic [BeatAddrW-1:0] beat_addr;
    logic [BurstW-1:0]    beats;
    logic [BeamW-1:0]     beam;
    logic [LevelW-1:0]    level;
    logic [GrainW-1:0]    grain;
    logic [EpochW-1:0]    epoch;
  } mem_request_t;

  // Memory write data beat from a client
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                last;
  } mem_write_t;

  // Memory read data beat to a client, in request order
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    mem_status_e         status;
    logic                last;
  } mem_read_t;

  // Memory write response to a client, in request order
  typedef struct packed {logic okay;} mem_write_response_t;

  // Plan-table entry
  typedef struct packed {
    logic [1:0]           reserved;
    logic [4:0]           depth_log2;
    logic [PlanBaseW-1:0] base_level2;
    logic [PlanBaseW-1:0] base_level1;
    logic [PlanBaseW-1:0] base_level0;
    logic [12:0]          low_row_level2;
    logic [12:0]          low_row_level1;
    logic [12:0]          max_row;
    logic [15:0]          ratio;
  } plan_entry_t;

  // Extent entry of a plan, after its merges: one beam's near history words per level
  typedef struct packed {
    logic [1:0]                   reserved;
    logic [PlanPointerW-1:0]      pointer_words_level2;
    logic [PlanPointerW-1:0]      pointer_words_level1;
    logic [PlanPointerW-1:0]      pointer_words_level0;
    logic [PlanBaseW-1:0]         tail_words_level2;
    logic [PlanBaseW-1:0]         tail_words_level1;
    logic [PlanBaseW-1:0]         tail_words_level0;
  } plan_extent_t;

  // Configuration of one epoch, as the units see it
  typedef struct packed {
    logic [3:0]           beams_log2;
    logic [3:0]           channels_log2;
    logic [3:0]           delay_log2;
    span_e                span;
    logic                 plan_bank;
    logic [FarShiftW-1:0] far_shift;
    logic [15:0]          clip_threshold;
    logic [7:0]           mean_shift;
    logic [7:0]           spread_shift;
    logic [3:0]           rfi_settle;
    logic [15:0]          spread_low;
    logic [15:0]          spread_high;
    logic [7:0]           excision_limit;
    logic [7:0]           mask_hold;
    logic [SnrW-1:0]      cand_threshold;
    logic [SnrW-1:0]      trigger_threshold;
    logic [CountW-1:0]    min_count;
    logic [15:0]          link_sweep;
    logic [15:0]          link_time;
    logic [3:0]           link_width;
    logic [31:0]          noise_var_seed;
    logic [15:0]          noise_mean_seed;
    logic [7:0]           noise_shift;
    logic [3:0]           noise_settle;
    logic [15:0]          trigger_holdoff;
    logic [15:0]          dump_pre;
    logic [15:0]          dump_post;
    logic [AxiAddrW-1:0]  data_base;
    logic [AxiAddrW-1:0]  beam_stride;
  } config_t;

  // Item issue and retire pulses for epoch tracking
  typedef struct packed {
    logic              valid;
    logic [EpochW-1:0] epoch;
  } epoch_pulse_t;

  // Grains after the first that one error event also covers
  localparam int unsigned EventSpanW = 16;

  // Arrival status of one beam span, reported by ingest after the span's last tile
  typedef struct packed {
    logic              valid;
    logic [BeamW-1:0]  beam;
    logic [GrainW-1:0] grain;
    logic              missing;
    logic              complete;
  } span_report_t;

  // Patrol scrub groups, one request and answer pair each
  typedef enum logic [2:0] {
    ScrubIngest  = 3'd0,
    ScrubRfi     = 3'd1,
    ScrubLadder  = 3'd2,
    ScrubNear    = 3'd3,
    ScrubFar     = 3'd4,
    ScrubCluster = 3'd5,
    ScrubBoxcar  = 3'd6
  } scrub_group_e;
  localparam int unsigned NumScrubGroups = 7;

  // Answer of a scrub group to its request
  typedef struct packed {
    logic gnt;
    logic wrapped;
  } scrub_answer_t;

  // Event of a scrub find, with the word address in the grain field and the RAM in the detail
  function automatic error_event_t scrub_find_event(logic uncorrectable, unit_e unit,
                                                    logic [DetailW-1:0] ram,
                                                    logic [GrainW-1:0] addr);
    error_event_t found;
    found.kind = uncorrectable ? ErrScrubUncorrectable : ErrScrubCorrectable;
    found.unit = unit;
    found.beam = '0;
    found.grain = addr;
    found.detail = ram;
    return found;
  endfunction

  // Times and grains wrap, so order them by their difference read as a signed number. The sign
  // of the difference is taken as a compare of the lower bits flipped by the top bits, which
  // maps to a comparator instead of a subtractor on the merge path.
  function automatic logic time_before(logic [SampleTimeW-1:0] first,
                                       logic [SampleTimeW-1:0] second);
    return (first[SampleTimeW-1] ^ second[SampleTimeW-1])
        ^ (first[SampleTimeW-2:0] < second[SampleTimeW-2:0]);
  endfunction

  function automatic logic grain_before(logic [GrainW-1:0] first, logic [GrainW-1:0] second);
    logic [GrainW-1:0] difference;
    difference = first - second;
    return difference[GrainW-1];
  endfunction

endpackage

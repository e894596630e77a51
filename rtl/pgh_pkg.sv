// Pronghorn-LDPC shared definitions

package pgh_pkg;

  // Block sizes
  localparam int unsigned NumChannels = 8;
  localparam int unsigned NumEngines = 4;
  localparam int unsigned NumPartitions = 8;
  localparam int unsigned NumBch = 2;
  localparam int unsigned NumBuffers = 16;
  localparam int unsigned NumContexts = 128;
  localparam int unsigned NumHostContexts = 120;
  localparam int unsigned NumSteps = 10;
  localparam int unsigned NumRetries = 7;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned RefreshDepth = 16;
  localparam int unsigned MaxOutstandingReads = 2;

  localparam int unsigned ChannelWidth = $clog2(NumChannels);
  localparam int unsigned EngineWidth = $clog2(NumEngines);
  localparam int unsigned PartitionWidth = $clog2(NumPartitions);
  localparam int unsigned BufferWidth = $clog2(NumBuffers);
  localparam int unsigned ContextWidth = $clog2(NumContexts);
  localparam int unsigned StepWidth = 4;
  localparam int unsigned QuotaWidth = BufferWidth + 1;

  // Code geometry
  localparam int unsigned Circulant = 128;
  localparam int unsigned NumLayers = 18;
  localparam int unsigned NumColumns = 148;
  localparam int unsigned InfoColumns = 130;
  localparam int unsigned TableWords = 304;
  localparam int unsigned CodeBits = NumColumns * Circulant;
  localparam int unsigned InfoBits = InfoColumns * Circulant;
  localparam int unsigned ColumnWidth = 8;
  localparam int unsigned ShiftWidth = $clog2(Circulant);
  localparam int unsigned TableAddrWidth = $clog2(TableWords);
  localparam logic [ColumnWidth-1:0] EmptyColumn = '1;

  // Fixed-point formats
  localparam int unsigned LlrWidth = 4;
  localparam int unsigned MessageWidth = 6;
  localparam int unsigned AppWidth = 8;
  localparam int unsigned MinSumOffset = 1;

  // Decode limits and cost
  localparam int unsigned IterationWidth = 6;
  localparam int unsigned LayerCountWidth = 11;
  localparam int unsigned CycleCountWidth = 16;
  localparam int unsigned CorrectedWidth = 15;
  localparam int unsigned CostPerIteration = 320;
  localparam int unsigned CostFill = 64;
  localparam int unsigned LargestCost = (2 ** IterationWidth) * CostPerIteration + CostFill;
  localparam int unsigned CleanLayersToStop = NumLayers;

  // Word k of a layer is written back WritebackLatency + k cycles after the
  // read of the layer's last word, and can be read again from the next cycle
  localparam int unsigned WritebackLatency = 10;

  // BCH outer code
  localparam int unsigned GfWidth = 15;
  localparam int unsigned BchT = 8;
  localparam int unsigned BchParityBits = 120;
  localparam int unsigned BchDataBits = 16512;
  localparam int unsigned BchBits = BchDataBits + BchParityBits;
  localparam int unsigned BchCountWidth = 4;
  localparam logic [GfWidth:0] GfPolynomial = 16'h8003;

  // Sector and data streams
  localparam int unsigned SectorDataBytes = 2048;
  localparam int unsigned SectorMetaBytes = 16;
  localparam int unsigned SectorBytes = SectorDataBytes + SectorMetaBytes;
  localparam int unsigned ChannelBeatWidth = 16;
  localparam int unsigned BeatsPerColumn = Circulant / ChannelBeatWidth;
  localparam int unsigned BeatsPerCodeword = CodeBits / ChannelBeatWidth;
  localparam int unsigned UnloadWidth = 64;
  localparam int unsigned UnloadBeats = InfoBits / UnloadWidth;
  localparam int unsigned ZeroCountWidth = 15;

  // Channel response timer and request tags
  localparam int unsigned ChanTimeoutWidth = 24;
  localparam logic [ChanTimeoutWidth-1:0] ChanTimeoutReset = 24'h01_0000;
  localparam int unsigned RequestTagWidth = 3;

  // AXI4 manager
  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned SectorBeats = SectorBytes / AxiStrbWidth;
  localparam int unsigned DescriptorBytes = 32;
  localparam int unsigned CompletionBytes = 16;

  // APB4
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // APB windows: registers and prefetch, patrol scrub, safety
  localparam int unsigned NumApbWindows = 3;
  localparam logic [NumApbWindows-1:0][ApbAddrWidth-1:0] ApbWindowBase = {12'hC00, 12'h800, 12'h000};
  localparam int unsigned ApbWindowRegs = 0;
  localparam int unsigned ApbWindowScrub = 1;
  localparam int unsigned ApbWindowSafe = 2;

  // Deficit scheduling
  localparam int unsigned DeficitWidth = 20;
  localparam int unsigned BookingWidth = 18;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned Quantum = 256;
  localparam int unsigned LongCost = 8192;
  localparam int unsigned DecisionPeriod = 12;
  localparam int unsigned PassSteps = 8;

  // Patrol budget
  localparam int unsigned BudgetWidth = CycleCountWidth + 4;
  localparam int unsigned BalanceWidth = BudgetWidth + 2;
  localparam int unsigned MaxPatrolBudget = 8192;
  localparam int unsigned BudgetWindowWidth = 16;

  // NAND address
  localparam int unsigned DieWidth = 3;
  localparam int unsigned NumDies = 1 << DieWidth;
  localparam int unsigned BlockWidth = 12;
  localparam int unsigned PageWidth = 10;
  localparam int unsigned CodewordIndexWidth = 3;
  localparam int unsigned OffsetWidth = 5;
  localparam int unsigned TagWidth = 16;

  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [EngineWidth-1:0] engine_t;
  typedef logic [PartitionWidth-1:0] partition_t;
  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [ContextWidth-1:0] context_t;
  typedef logic [StepWidth-1:0] step_t;
  typedef logic [ColumnWidth-1:0] column_t;
  typedef logic [IterationWidth-1:0] iteration_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [AxiAddrWidth-1:0] address_t;
  typedef logic signed [LlrWidth-1:0] llr_t;
  typedef logic signed [MessageWidth-1:0] message_t;
  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic [NumEngines-1:0] engine_mask_t;

  // Ladder steps
  localparam step_t StepHard = 4'd0;
  localparam step_t StepSoft = 4'd8;
  localparam step_t StepRaw = 4'd9;

  typedef enum logic [0:0] {
    ReadHard = 1'b0,
    ReadSoft = 1'b1
  } read_kind_e;

  typedef enum logic [1:0] {
    ReadOk = 2'd0,
    ReadChannelError = 2'd1,
    ReadMemoryError = 2'd2
  } read_status_e;

  typedef enum logic [1:0] {
    DecodeConverged = 2'd0,
    DecodeFailed = 2'd1,
    DecodeRaw = 2'd2,
    DecodeMemoryError = 2'd3
  } decode_status_e;

  typedef enum logic [1:0] {
    BchCorrected = 2'd0,
    BchFailed = 2'd1,
    BchRaw = 2'd2,
    BchMemoryError = 2'd3
  } bch_status_e;

  // Completion status, as written into the completion record
  typedef enum logic [3:0] {
    StatusOk = 4'd0,
    StatusErased = 4'd1,
    StatusUncorrectable = 4'd2,
    StatusDescriptorError = 4'd3,
    StatusChannelError = 4'd4,
    StatusBusError = 4'd5,
    StatusMemoryError = 4'd6
  } cpl_status_e;

  // Ladder verdict on a finished read
  typedef enum logic [0:0] {
    VerdictRelease = 1'b0,
    VerdictDecode = 1'b1
  } verdict_e;

  // Code table word, one pair of circulants per processing cycle
  typedef struct packed {
    logic layer_end;
    column_t column_even;
    logic [ShiftWidth-1:0] shift_even;
    column_t column_odd;
    logic [ShiftWidth-1:0] shift_odd;
  } table_word_t;

  localparam int unsigned TableWordWidth = $bits(table_word_t);

  // Descriptor as fetched from the ring
  typedef struct packed {
    logic [3:0] channel;
    logic [3:0] codeword;
    logic [DieWidth-1:0] die;
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0] page;
    logic [TagWidth-1:0] tag;
    address_t destination;
  } descriptor_t;

  // NAND address of one codeword
  typedef struct packed {
    logic [DieWidth-1:0] die;
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0] page;
    logic [CodewordIndexWidth-1:0] codeword;
  } nand_address_t;

  // Request on an external channel port
  typedef struct packed {
    nand_address_t address;
    read_kind_e kind;
    offset_t offset;
    logic [RequestTagWidth-1:0] tag;
  } nand_request_t;

  // Per-partition LUT of one step, indexed by {strong, center}
  typedef llr_t [3:0] lut_step_t;

  // Patrol region and budget of one partition
  typedef struct packed {
    logic enable;
    logic [NumChannels-1:0] channels;
    logic [NumDies-1:0] dies;
    logic [BlockWidth-1:0] first_block;
    logic [BlockWidth-1:0] last_block;
    logic [PageWidth-1:0] first_page;
    logic [PageWidth-1:0] last_page;
    logic [BudgetWidth-1:0] budget;
  } patrol_config_t;

  // Active settings of one partition
  typedef struct packed {
    logic enable;
    context_t region_base;
    logic [ContextWidth:0] region_size;
    engine_mask_t engine_mask;
    logic [WeightWidth-1:0] weight;
    logic [QuotaWidth-1:0] quota;
    logic [QuotaWidth-1:0] reserve;
    iteration_t hard_limit;
    iteration_t soft_limit;
    logic [ZeroCountWidth-1:0] erased_threshold;
    offset_t base_offset;
    offset_t soft_offset;
    logic soft_enable;
    logic [2:0] retry_count;
    offset_t [NumRetries-1:0] retry_offset;
    step_t refresh_step;
    logic [CorrectedWidth-1:0] refresh_corrected;
    lut_step_t [NumSteps-1:0] lut;
    patrol_config_t patrol;
  } partition_config_t;

  // Read issued by the ladder to one channel
  typedef struct packed {
    context_t context_id;
    step_t step;
    partition_t partition;
    nand_request_t request;
  } read_command_t;

  // Column block written by a channel into a codeword buffer
  typedef struct packed {
    buffer_t buffer;
    column_t column;
    logic plane;
    logic [Circulant-1:0] data;
  } buffer_write_t;

  // Read completion reported by a channel to the ladder
  typedef struct packed {
    context_t context_id;
    step_t step;
    buffer_t buffer;
    read_status_e status;
    logic [ZeroCountWidth-1:0] zero_count;
  } read_done_t;

  // Verdict on a finished read, from the ladder
  typedef struct packed {
    verdict_e verdict;
    buffer_t buffer;
    channel_t channel;
    partition_t partition;
    context_t context_id;
    step_t step;
  } read_verdict_t;

  // Decode job carried with an engine load
  typedef struct packed {
    context_t context_id;
    partition_t partition;
    step_t step;
    iteration_t iteration_limit;
    logic raw;
  } decode_job_t;

  // Engine grant issued by the matcher
  typedef struct packed {
    buffer_t buffer;
    engine_t engine;
    decode_job_t job;
  } load_command_t;

  // Decode result reported by an engine to the ladder
  typedef struct packed {
    context_t context_id;
    step_t step;
    decode_status_e status;
    iteration_t iterations;
    logic [CorrectedWidth-1:0] corrected;
  } decode_result_t;

  // Engine cycles reported to the matcher when a decode stops
  typedef struct packed {
    partition_t partition;
    iteration_t iteration_limit;
    logic [CycleCountWidth-1:0] cycles;
    logic patrol;
  } engine_usage_t;

  // Header of a hard-decision unload
  typedef struct packed {
    context_t context_id;
    partition_t partition;
    step_t step;
    logic raw;
  } unload_header_t;

  // Outcome of one BCH decode
  typedef struct packed {
    context_t context_id;
    step_t step;
    bch_status_e status;
    logic [BchCountWidth-1:0] corrected;
  } bch_result_t;

  // Slot opened at admission
  typedef struct packed {
    context_t context_id;
    partition_t partition;
    logic [TagWidth-1:0] tag;
    address_t destination;
  } slot_open_t;

  // Final outcome of a context, handed to completion
  typedef struct packed {
    context_t context_id;
    cpl_status_e status;
    step_t step;
    iteration_t iterations;
    logic [CorrectedWidth-1:0] ldpc_corrected;
    logic [BchCountWidth-1:0] bch_corrected;
    logic refresh;
    logic sector_follows;
    logic erased_fill;
  } slot_finish_t;

  // Completion ring of one partition
  typedef struct packed {
    address_t base;
    logic [3:0] size_log2;
    logic [15:0] consumer;
  } completion_ring_t;

  // Refresh request read by software
  typedef struct packed {
    partition_t partition;
    channel_t channel;
    nand_address_t address;
    logic reason_step;
    logic reason_corrected;
    logic reason_uncorrectable;
  } refresh_request_t;

  // Queued refresh request, one per block
  localparam int unsigned RefreshCountWidth = $clog2(RefreshDepth + 1);

  typedef struct packed {
    partition_t partition;
    channel_t channel;
    logic [DieWidth-1:0] die;
    logic [BlockWidth-1:0] block;
    logic [2:0] reasons;
  } refresh_entry_t;

  // Event of one protected RAM, to the safety and scrub units
  localparam int unsigned RamAddressWidth = 16;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic scrub_pass;
    logic [RamAddressWidth-1:0] address;
  } ram_event_t;

  typedef logic [CycleCountWidth+1:0] cost_t;

  // Outcome of a finished patrol read
  typedef struct packed {
    partition_t partition;
    cpl_status_e status;
    step_t step;
    logic [CorrectedWidth-1:0] corrected;
  } patrol_result_t;

  // TMR sources, one per unit instance
  localparam int unsigned TmrRegs = 0;
  localparam int unsigned TmrLadder = 1;
  localparam int unsigned TmrChan = 2;
  localparam int unsigned TmrLlr = 3;
  localparam int unsigned TmrMatch = 4;
  localparam int unsigned TmrLdpc = 5;
  localparam int unsigned TmrBchArb = TmrLdpc + NumEngines;
  localparam int unsigned TmrBch = TmrBchArb + 1;
  localparam int unsigned TmrCpl = TmrBch + NumBch;
  localparam int unsigned TmrScrub = TmrCpl + 1;
  localparam int unsigned TmrSafe = TmrScrub + 1;
  localparam int unsigned TmrResetSync = TmrSafe + 1;
  localparam int unsigned NumTmrSources = TmrResetSync + 1;

  // RAM wrapper instances of each unit
  localparam int unsigned NumRegsRams = 1;
  localparam int unsigned NumLadderRams = 2;
  localparam int unsigned NumChanRams = NumChannels;
  localparam int unsigned NumLlrPlanes = 2;
  localparam int unsigned NumLlrRams = NumBuffers * NumLlrPlanes;
  localparam int unsigned NumLdpcRams = 14;
  localparam int unsigned NumBchRams = 1;
  localparam int unsigned NumCplRams = 2;

  // Wrapper instances within an engine
  localparam int unsigned LdpcRamInput = 0;
  localparam int unsigned LdpcRamTable = 4;
  localparam int unsigned LdpcRamApp = 5;
  localparam int unsigned LdpcRamSummary = 7;
  localparam int unsigned LdpcRamSign = 8;
  localparam int unsigned LdpcRamQueue = 9;
  localparam int unsigned LdpcRamHard = 10;

  // Wrapper instances in the top-level event vector
  localparam int unsigned RamEventRegs = 0;
  localparam int unsigned RamEventLadder = RamEventRegs + NumRegsRams;
  localparam int unsigned RamEventChan = RamEventLadder + NumLadderRams;
  localparam int unsigned RamEventLlr = RamEventChan + NumChanRams;
  localparam int unsigned RamEventLdpc = RamEventLlr + NumLlrRams;
  localparam int unsigned RamEventBch = RamEventLdpc + NumEngines * NumLdpcRams;
  localparam int unsigned RamEventCpl = RamEventBch + NumBch * NumBchRams;
  localparam int unsigned NumRamEvents = RamEventCpl + NumCplRams;

  // RAM sources, one per memory; the banks of a memory share its source
  localparam int unsigned LdpcSources = 7;
  localparam int unsigned RamPrefetch = 0;
  localparam int unsigned RamDescriptor = 1;
  localparam int unsigned RamLink = 2;
  localparam int unsigned RamChan = 3;
  localparam int unsigned RamLlr = RamChan + NumChannels;
  localparam int unsigned RamLdpc = RamLlr + NumBuffers;
  localparam int unsigned RamBch = RamLdpc + NumEngines * LdpcSources;
  localparam int unsigned RamCplOpen = RamBch + NumBch;
  localparam int unsigned RamCplFinish = RamCplOpen + 1;
  localparam int unsigned NumRamSources = RamCplFinish + 1;
  localparam int unsigned RamSourceWidth = 8;
  localparam int unsigned RamBankWidth = 8;

  // Source of the memory that a wrapper instance belongs to
  function automatic int unsigned ram_source(input int unsigned ram_index);
    int unsigned engine_offset;
    int unsigned local_index;
    if (ram_index < RamEventLadder) return RamPrefetch;
    if (ram_index < RamEventChan) return RamDescriptor + (ram_index - RamEventLadder);
    if (ram_index < RamEventLlr) return RamChan + (ram_index - RamEventChan);
    if (ram_index < RamEventLdpc) return RamLlr + (ram_index - RamEventLlr) / NumLlrPlanes;
    if (ram_index < RamEventBch) begin
      engine_offset = (ram_index - RamEventLdpc) / NumLdpcRams;
      local_index = (ram_index - RamEventLdpc) % NumLdpcRams;
      if (local_index < LdpcRamTable) return RamLdpc + LdpcSources * engine_offset;
      if (local_index < LdpcRamApp) return RamLdpc + LdpcSources * engine_offset + 1;
      if (local_index < LdpcRamSummary) return RamLdpc + LdpcSources * engine_offset + 2;
      if (local_index < LdpcRamQueue) begin
        return RamLdpc + LdpcSources * engine_offset + 3 + (local_index - LdpcRamSummary);
      end
      if (local_index < LdpcRamHard) return RamLdpc + LdpcSources * engine_offset + 5;
      return RamLdpc + LdpcSources * engine_offset + 6;
    end
    if (ram_index < RamEventCpl) return RamBch + (ram_index - RamEventBch);
    return RamCplOpen + (ram_index - RamEventCpl);
  endfunction

  // Position of a wrapper instance among the banks of its memory
  function automatic int unsigned ram_bank(input int unsigned ram_index);
    int unsigned local_index;
    if (ram_index >= RamEventLlr && ram_index < RamEventLdpc) begin
      return (ram_index - RamEventLlr) % NumLlrPlanes;
    end
    if (ram_index >= RamEventLdpc && ram_index < RamEventBch) begin
      local_index = (ram_index - RamEventLdpc) % NumLdpcRams;
      if (local_index < LdpcRamTable) return local_index - LdpcRamInput;
      if (local_index >= LdpcRamApp && local_index < LdpcRamSummary) return local_index - LdpcRamApp;
      if (local_index >= LdpcRamHard) return local_index - LdpcRamHard;
    end
    return 0;
  endfunction

  // Maximum engine cost booked for one decode
  function automatic logic [CycleCountWidth+1:0] max_cost(input iteration_t limit);
    return (CycleCountWidth + 2)'((int'(limit) + 1) * CostPerIteration + CostFill);
  endfunction

  // Iteration limit of a ladder step, zero for the raw step
  function automatic iteration_t step_limit(input iteration_t hard_limit,
                                            input iteration_t soft_limit, input step_t step);
    if (step == StepRaw) return '0;
    if (step == StepSoft) return soft_limit;
    return hard_limit;
  endfunction

endpackage

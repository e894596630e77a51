// Register file definitions

package pgh_regs_pkg;

  import pgh_pkg::*;

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h5047_4831;

  // Global register word indices
  localparam int unsigned GlobalIndexWidth = 6;
  typedef logic [GlobalIndexWidth-1:0] global_index_t;
  localparam global_index_t RegId = 6'd0;
  localparam global_index_t RegControl = 6'd1;
  localparam global_index_t RegStatus = 6'd2;
  localparam global_index_t RegIrqStatus = 6'd3;
  localparam global_index_t RegIrqEnable = 6'd4;
  localparam global_index_t RegTableIndex = 6'd5;
  localparam global_index_t RegTableData = 6'd6;
  localparam global_index_t RegTableControl = 6'd7;
  localparam global_index_t RegChanTimeout = 6'd8;
  localparam global_index_t RegEngineCycles = 6'd16;

  // Partition register word indices
  localparam int unsigned PartitionIndexWidth = 5;
  typedef logic [PartitionIndexWidth-1:0] partition_index_t;
  localparam partition_index_t RegRingBase = 5'd0;
  localparam partition_index_t RegRingSize = 5'd1;
  localparam partition_index_t RegRingProducer = 5'd2;
  localparam partition_index_t RegRingConsumer = 5'd3;
  localparam partition_index_t RegCplBase = 5'd4;
  localparam partition_index_t RegCplSize = 5'd5;
  localparam partition_index_t RegCplConsumer = 5'd6;
  localparam partition_index_t RegCplProducer = 5'd7;
  localparam partition_index_t RegPartControl = 5'd8;
  localparam partition_index_t RegPartStatus = 5'd9;
  localparam partition_index_t RegRegion = 5'd10;
  localparam partition_index_t RegSchedule = 5'd11;
  localparam partition_index_t RegLimits = 5'd12;
  localparam partition_index_t RegOffsets = 5'd13;
  localparam partition_index_t RegRetryA = 5'd14;
  localparam partition_index_t RegRetryB = 5'd15;
  localparam partition_index_t RegRefresh = 5'd16;
  localparam partition_index_t RegLut = 5'd17;
  localparam partition_index_t RegPatrolBlocks = 5'd22;
  localparam partition_index_t RegPatrolTarget = 5'd23;
  localparam partition_index_t RegPatrolBudget = 5'd24;
  localparam partition_index_t RegRank = 5'd25;
  localparam partition_index_t RegPatrolPages = 5'd26;

  // Interrupt bits
  localparam int unsigned IrqBits = 22;
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqError = 8;
  localparam int unsigned IrqTableFault = 20;
  localparam int unsigned IrqApply = 21;
  localparam logic [IrqBits-1:0] IrqFields = 22'h30_FFFF;

  // LUT reset values: +4 -4 +7 -7 for hard steps, +2 -2 +7 -7 for the soft step
  localparam lut_step_t LutHardDefault = 16'h97C4;
  localparam lut_step_t LutSoftDefault = 16'h97E2;

  localparam int unsigned CountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned SlotWidth = $clog2(PrefetchDepth);
  localparam int unsigned RingBaseShift = $clog2(DescriptorBytes);
  localparam int unsigned CplBaseShift = $clog2(CompletionBytes);

  // Partition control state
  typedef struct packed {
    logic enabled;
    logic error;
    logic apply_pending;
    logic apply_settled;
    logic applied;
    logic apply_refused;
  } part_control_t;

  // Ring registers and indices
  typedef struct packed {
    logic [AxiAddrWidth-RingBaseShift-1:0] ring_base;
    logic [3:0] ring_size;
    logic [15:0] ring_producer;
    logic [15:0] ring_consumer;
    logic [AxiAddrWidth-CplBaseShift-1:0] cpl_base;
    logic [3:0] cpl_size;
    logic [15:0] cpl_consumer;
  } ring_t;

  // Prefetch slot of a partition
  typedef logic [SlotWidth-1:0] slot_t;

  // Prefetch queue and fetch bookkeeping
  typedef struct packed {
    logic [CountWidth-1:0] outstanding;
    logic [CountWidth-1:0] count;
    slot_t head;
    slot_t tail;
    logic staged;
    logic reading;
    logic second_beat;
    logic beat_error;
  } prefetch_t;

  // Settings after reset
  function automatic partition_config_t default_settings();
    partition_config_t settings;
    settings = '0;
    for (int step = 0; step < NumSteps; step++) begin
      settings.lut[step] = (step == int'(StepSoft)) ? LutSoftDefault : LutHardDefault;
    end
    return settings;
  endfunction

  // Decode the first beat of a descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic descriptor_t decode_descriptor(input logic [AxiDataWidth-1:0] beat);
    descriptor_t descriptor;
    descriptor.destination = beat[31:0];
    descriptor.tag = beat[47:32];
    descriptor.channel = beat[51:48];
    descriptor.codeword = beat[55:52];
    descriptor.die = beat[58:56];
    descriptor.block = beat[75:64];
    descriptor.page = beat[89:80];
    return descriptor;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

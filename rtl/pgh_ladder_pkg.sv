// Recovery ladder definitions

package pgh_ladder_pkg;

  import pgh_pkg::*;

  localparam int unsigned NumQueues = NumChannels * NumPartitions;
  localparam int unsigned QueueWidth = $clog2(NumQueues);
  localparam int unsigned NandAddressWidth = $bits(nand_address_t);
  localparam int unsigned RingCountWidth = ContextWidth + 1;

  typedef logic [QueueWidth-1:0] queue_t;

  typedef enum logic [2:0] {
    ContextFree     = 3'd0,
    ContextQueued   = 3'd1,
    ContextReading  = 3'd2,
    ContextDecoding = 3'd3,
    ContextChecking = 3'd4,
    ContextFinished = 3'd5,
    ContextStranded = 3'd6,
    ContextParked   = 3'd7
  } context_state_e;

  // Control state of one context
  typedef struct packed {
    context_state_e state;
    step_t step;
    partition_t partition;
    channel_t channel;
    iteration_t iterations;
    logic [CorrectedWidth-1:0] corrected;
  } context_entry_t;

  localparam int unsigned ContextEntryWidth = $bits(context_entry_t);

  // Queue of one channel and partition
  typedef struct packed {
    logic valid;
    logic pending;
    context_t head;
    context_t tail;
  } queue_state_t;

  // Admission offered to the event stage
  typedef struct packed {
    context_t context_id;
    partition_t partition;
    logic patrol;
    logic malformed;
    channel_t channel;
    nand_address_t address;
    logic [TagWidth-1:0] tag;
    address_t destination;
  } admission_t;

  // Sizes of a reduced ladder
  // A queue index is the channel above the partition bits, so the partition count must be a
  // power of two. One partition leaves no partition bit, which the request and queue selects
  // cannot take.
  function automatic bit size_supported(input int unsigned partitions, input int unsigned channels,
                                        input int unsigned contexts);
    return partitions >= 2 && partitions == 2 ** $clog2(partitions) && partitions <= NumPartitions
        && channels <= NumChannels && contexts <= NumContexts && contexts > partitions;
  endfunction

  function automatic int unsigned host_contexts_of(input int unsigned contexts,
                                                   input int unsigned partitions);
    return contexts - partitions;
  endfunction

  function automatic int unsigned partition_bits_of(input int unsigned partitions);
    return $clog2(partitions);
  endfunction

  function automatic int unsigned context_bits_of(input int unsigned contexts);
    return $clog2(contexts);
  endfunction

  function automatic int unsigned queue_count_of(input int unsigned channels,
                                                 input int unsigned partitions);
    return channels * partitions;
  endfunction

  // Queue index of a channel and partition
  function automatic queue_t queue_of(input channel_t channel, input partition_t partition,
                                      input int unsigned partition_bits);
    partition_t kept;

    // Move the used partition bits to the top of their field, so that shifting the pair
    // down drops the unused ones. An OR of the two fields would leave gates in elaboration.
    kept = partition << (PartitionWidth - partition_bits);
    return queue_t'({channel, kept} >> (PartitionWidth - partition_bits));
  endfunction

  function automatic step_t next_step(input step_t step, input logic [2:0] retry_count,
                                      input logic soft_enable);
    if (step < step_t'(retry_count)) return step + 1'b1;
    if (soft_enable && step < StepSoft) return StepSoft;
    return StepRaw;
  endfunction

  function automatic read_kind_e kind_of(input step_t step);
    return (step == StepSoft) ? ReadSoft : ReadHard;
  endfunction

  function automatic offset_t offset_of(input step_t step, input offset_t base_offset,
                                        input offset_t soft_offset,
                                        input offset_t [NumRetries-1:0] retry_offset);
    logic [2:0] retry;
    retry = 3'(step - 4'd1);
    if (step == StepSoft) return soft_offset;
    if (step >= 4'd1 && step <= 4'd7) return retry_offset[retry];
    return base_offset;
  endfunction

endpackage

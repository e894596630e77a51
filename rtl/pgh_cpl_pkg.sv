// Completion unit definitions

package pgh_cpl_pkg;

  import pgh_pkg::*;

  localparam int unsigned NumSources = NumBch + 1 + NumPartitions;
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned FillSource = NumBch;
  localparam int unsigned RecordSource = NumBch + 1;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstLengthWidth = $clog2(BurstBeats);
  localparam int unsigned SectorCountWidth = $clog2(SectorBeats + 1);
  localparam int unsigned OutstandingBursts = 16;
  localparam int unsigned WriteOrderDepth = 4;
  localparam int unsigned RecordWidth = 96;

  typedef logic [SourceWidth-1:0] source_t;

  // One write burst as requested by a source
  typedef struct packed {
    address_t address;
    logic [BurstLengthWidth-1:0] length;
    context_t context_id;
    partition_t partition;
    logic record;
    logic sector_last;
  } burst_t;

  // Burst waiting for its data beats
  typedef struct packed {
    source_t source;
    logic [BurstLengthWidth-1:0] length;
    logic sector_last;
  } write_order_t;

  // Burst waiting for its write response
  typedef struct packed {
    context_t context_id;
    partition_t partition;
    logic record;
    logic sector_last;
  } response_t;

  // Slot fields written at open
  typedef struct packed {
    partition_t partition;
    logic [TagWidth-1:0] tag;
    address_t destination;
  } slot_open_entry_t;

  // Slot fields written at finish
  typedef struct packed {
    cpl_status_e status;
    step_t step;
    iteration_t iterations;
    logic [CorrectedWidth-1:0] ldpc_corrected;
    logic [BchCountWidth-1:0] bch_corrected;
    logic refresh;
  } slot_finish_entry_t;

  // Per-slot progress flags
  typedef struct packed {
    partition_t partition;
    logic finished;
    logic expect_sector;
    logic sector_done;
    logic bus_error;
    logic memory_error;
  } slot_flags_t;

endpackage

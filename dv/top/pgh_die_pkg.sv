// NAND die model

package pgh_die_pkg;
  import pgh_pkg::*;

  localparam logic [31:0] DefaultSeed = 32'h5EED0001;
  localparam logic [31:0] Golden = 32'h9E3779B9;
  localparam int ErasedLevel = 1000;
  localparam int ProgrammedLevel = 3000;
  localparam int NominalThreshold = 2000;
  localparam int ThresholdStep = 40;
  localparam int SoftDelta = 120;
  localparam int NoiseCenter = 510;
  localparam int NumDies = 8;

  // Channel fault kinds
  localparam int FaultNone = 0;
  localparam int FaultFlag = 1;
  localparam int FaultShort = 2;
  localparam int FaultLong = 3;
  localparam int FaultNoLast = 4;
  localparam int FaultExtraLast = 5;
  localparam int FaultStop = 6;
  localparam int FaultStopResume = 7;
  localparam int FaultSilent = 8;
  localparam int FaultWrongTag = 9;
  localparam int FaultStaleTag = 10;
  localparam int FaultStopTimeout = 11;

  // Channel faults as the port sees them
  localparam int CauseFraming = 1;
  localparam int CauseTimeout = 2;

  typedef logic [CodeBits-1:0] codeword_t;

  // Page images, die classes and faults shared by every channel model
  logic [31:0] seed = DefaultSeed;
  codeword_t page_image[logic [31:0]];
  int fault_kind[logic [31:0]];
  int fault_transfer[logic [31:0]];
  int die_drift[NumChannels][NumDies];
  int die_spread[NumChannels][NumDies];

  // Channel model settings and state the tests see
  int gap_percent[NumChannels] = '{default: 10};
  int channel_outstanding[NumChannels];
  bit request_ready_high = 1'b0;

  // Channel fault settings and the faults each channel model saw
  typedef struct {
    int channel;
    int cause;
    longint at;
    int reads;
  } channel_fault_t;

  typedef struct {
    int fault;
    int channel;
    logic [31:0] word;
    logic kind;
    int ordinal;
    bit presented;
  } faulted_read_t;

  int chan_timeout = int'(ChanTimeoutReset);
  int stray_beats[NumChannels];
  bit stray_alternate[NumChannels];
  channel_fault_t channel_faults[$];
  faulted_read_t faulted_reads[$];
  int dropped_runs[NumChannels];
  int dropped_beats[NumChannels];
  int timeouts_seen[NumChannels];
  int framings_seen[NumChannels];
  int stalled_drops[NumChannels];
  int timeout_drops[NumChannels];

  function automatic logic [31:0] fmix32(input logic [31:0] value);
    logic [31:0] h;
    h = value;
    h = h ^ (h >> 16);
    h = h * 32'h85EBCA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic logic [31:0] address_word(input int channel, input nand_address_t address);
    return (32'(channel) << 28) | (32'(address.die) << 25) | (32'(address.block) << 13)
        | (32'(address.page) << 3) | 32'(address.codeword);
  endfunction

  function automatic logic [31:0] page_key(input logic [31:0] word);
    return fmix32(word ^ seed);
  endfunction

  function automatic logic [31:0] cell_hash(input logic [31:0] key, input int bit_index);
    return fmix32(key + 32'(bit_index) * Golden);
  endfunction

  // Sum the hash bytes and scale by the spread. The shift must stay arithmetic so that
  // negative values round down as in the Python model.
  function automatic int noise(input logic [31:0] hash, input int spread);
    int total;
    total = int'(hash[7:0]) + int'(hash[15:8]) + int'(hash[23:16]) + int'(hash[31:24]);
    return ((total - NoiseCenter) * spread) >>> 8;
  endfunction

  function automatic int threshold(input offset_t index);
    return NominalThreshold + ThresholdStep * int'($signed(index));
  endfunction

  // Set every die to the good class
  function automatic void set_default_dies();
    for (int c = 0; c < NumChannels; c++) begin
      for (int d = 0; d < NumDies; d++) begin
        die_drift[c][d]  = 40;
        die_spread[c][d] = 600;
      end
    end
  endfunction

  function automatic void clear_pages();
    page_image.delete();
    fault_kind.delete();
    fault_transfer.delete();
  endfunction

  // Forget the channel faults of an earlier run
  function automatic void clear_channel_faults();
    channel_faults.delete();
    faulted_reads.delete();
    foreach (dropped_runs[c]) begin
      dropped_runs[c] = 0;
      dropped_beats[c] = 0;
      timeouts_seen[c] = 0;
      framings_seen[c] = 0;
      stalled_drops[c] = 0;
      timeout_drops[c] = 0;
      stray_beats[c] = 0;
      stray_alternate[c] = 1'b0;
    end
  endfunction

  // Read a codeword at up to three thresholds
  function automatic void sense(input int channel, input nand_address_t address,
                                input int thresholds[3], input int count,
                                output codeword_t reads[3]);
    logic [31:0] word;
    logic [31:0] key;
    codeword_t stored;
    int drift;
    int spread;
    int voltage;
    word = address_word(channel, address);
    key = page_key(word);
    stored = page_image.exists(word) ? page_image[word] : '1;
    drift = die_drift[channel][address.die];
    spread = die_spread[channel][address.die];
    for (int r = 0; r < 3; r++) reads[r] = '0;
    for (int n = 0; n < CodeBits; n++) begin
      voltage = (stored[n] ? ErasedLevel : ProgrammedLevel) - drift +
          noise(cell_hash(key, n), spread);
      for (int r = 0; r < count; r++) reads[r][n] = voltage < thresholds[r];
    end
  endfunction

endpackage

// BCH decoder arithmetic and stage records

package pgh_bch_pkg;

  import pgh_pkg::*;

  typedef logic [GfWidth-1:0] gf_t;

  localparam int unsigned GfOrder = (1 << GfWidth) - 1;
  localparam logic [GfWidth-1:0] GfReduction = GfPolynomial[GfWidth-1:0];

  // Syndromes run over the whole 16,640-bit information part, so bit i is the
  // coefficient of x^(LastDegree - i) and the pad bits take the lowest degrees
  localparam int unsigned LastDegree = InfoBits - 1;
  localparam int unsigned NumSyndromes = 2 * BchT;
  localparam int unsigned NumOddSyndromes = BchT;

  // Buffer layout
  localparam int unsigned BufferSlots = 2;
  localparam int unsigned BufferDepth = BufferSlots * SectorBeats;
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);
  localparam int unsigned SectorWordWidth = $clog2(SectorBeats + 1);
  localparam int unsigned BeatCountWidth = $clog2(UnloadBeats);
  localparam int unsigned LastBeatBits = BchBits - (UnloadBeats - 1) * UnloadWidth;

  // Chien search
  localparam int unsigned ChienWays = 32;
  localparam int unsigned ChienCycles = (BchBits + ChienWays - 1) / ChienWays;
  localparam int unsigned ChienCycleWidth = $clog2(ChienCycles);
  localparam int unsigned ChienLastWays = BchBits - (ChienCycles - 1) * ChienWays;
  localparam int unsigned ChienPerWord = AxiDataWidth / ChienWays;
  localparam int unsigned DegreeWidth = $clog2(NumSyndromes);
  localparam int unsigned RootCountWidth = 6;

  typedef gf_t [BchT:0] locator_t;
  typedef gf_t [NumOddSyndromes-1:0] odd_syndromes_t;
  typedef gf_t [NumSyndromes-1:0] syndromes_t;

  // Chien cycles that found roots, kept for the output corrections
  typedef struct packed {
    logic valid;
    logic [ChienCycleWidth-1:0] cycle;
    logic [ChienWays-1:0] hits;
  } error_entry_t;

  typedef error_entry_t [BchT-1:0] error_list_t;

  // Finished syndrome pass
  typedef struct packed {
    unload_header_t header;
    logic slot;
    logic input_error;
    odd_syndromes_t syndromes;
  } syndrome_job_t;

  // Decoded sector waiting for the output stage
  typedef struct packed {
    unload_header_t header;
    logic slot;
    bch_status_e status;
    logic [BchCountWidth-1:0] corrected;
    error_list_t errors;
  } sector_job_t;

  // Multiply by alpha
  function automatic gf_t gf_times_alpha(input gf_t value);
    gf_t shifted;
    shifted = {value[GfWidth-2:0], 1'b0};
    if (value[GfWidth-1]) begin
      shifted = shifted ^ GfReduction;
    end
    return shifted;
  endfunction

  // Multiply two elements
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t [GfWidth-1:0] terms;
    gf_t column;
    gf_t product;
    terms[0] = a;
    for (int k = 1; k < GfWidth; k++) begin
      terms[k] = gf_times_alpha(terms[k-1]);
    end
    for (int r = 0; r < GfWidth; r++) begin
      for (int k = 0; k < GfWidth; k++) begin
        column[k] = b[k] & terms[k][r];
      end
      product[r] = ^column;
    end
    return product;
  endfunction

  // Power of alpha, exponent reduced modulo the field order
  function automatic gf_t gf_alpha_power(input int unsigned exponent);
    gf_t result;
    gf_t base;
    int unsigned remaining;
    result = gf_t'(1);
    base = gf_t'(2);
    remaining = exponent % GfOrder;
    while (remaining != 0) begin
      if (remaining[0]) begin
        result = gf_mul(result, base);
      end
      base = gf_mul(base, base);
      remaining = remaining >> 1;
    end
    return result;
  endfunction

  // Rows of the matrix that multiplies by a constant factor
  function automatic gf_t [GfWidth-1:0] gf_const_rows(input gf_t factor);
    gf_t [GfWidth-1:0] rows;
    gf_t term;
    rows = '0;
    term = factor;
    for (int k = 0; k < GfWidth; k++) begin
      for (int r = 0; r < GfWidth; r++) begin
        rows[r][k] = term[r];
      end
      term = gf_times_alpha(term);
    end
    return rows;
  endfunction

  // Rows of the squaring map, which is linear in characteristic 2
  function automatic gf_t [GfWidth-1:0] gf_square_rows();
    gf_t [GfWidth-1:0] rows;
    gf_t image;
    rows = '0;
    for (int k = 0; k < GfWidth; k++) begin
      image = gf_alpha_power(2 * k);
      for (int r = 0; r < GfWidth; r++) begin
        rows[r][k] = image[r];
      end
    end
    return rows;
  endfunction

  localparam gf_t [GfWidth-1:0] SquareRows = gf_square_rows();

  // Square an element
  function automatic gf_t gf_square(input gf_t value);
    gf_t result;
    for (int r = 0; r < GfWidth; r++) begin
      result[r] = ^(value & SquareRows[r]);
    end
    return result;
  endfunction

endpackage

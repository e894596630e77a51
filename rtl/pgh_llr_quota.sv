// Buffer quotas and free list

module pgh_llr_quota
  import pgh_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           enable_i,
    input  logic       [NumPartitions-1:0]                 partition_enable_i,
    input  logic       [NumPartitions-1:0][QuotaWidth-1:0] quota_i,
    input  logic       [NumPartitions-1:0][QuotaWidth-1:0] reserve_i,
    output logic       [NumPartitions-1:0]                 can_reserve_o,
    input  logic                                           reserve_valid_i,
    input  partition_t                                     reserve_partition_i,
    output buffer_t                                        reserve_buffer_o,
    input  logic       [   NumBuffers-1:0]                 release_i,
    output logic       [   NumBuffers-1:0]                 free_o,
    output logic       [NumPartitions-1:0][QuotaWidth-1:0] held_o,
    output logic       [    BufferWidth:0]                 free_count_o,
    output logic                                           tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned NeedWidth = QuotaWidth + PartitionWidth;

  typedef struct packed {
    logic [NumBuffers-1:0]                    free;
    partition_t [NumBuffers-1:0]              owner;
    logic [NumPartitions-1:0][QuotaWidth-1:0] held;
    logic [NumPartitions-1:0][QuotaWidth-1:0] reserve;
    logic [BufferWidth:0]                     free_count;
  } state_t;

  localparam state_t ResetState = '{
      free: '1,
      owner: '0,
      held: '0,
      reserve: '0,
      free_count: (BufferWidth + 1)'(NumBuffers)
  };

  state_t state_d, state_q;
  logic [NumPartitions-1:0][QuotaWidth-1:0] shortfall;
  logic [NeedWidth-1:0] total_shortfall;
  logic [NumPartitions-1:0][QuotaWidth-1:0] lowered;
  logic [NumPartitions-1:0][QuotaWidth-1:0] new_shortfall;
  logic [NeedWidth-1:0] new_total_shortfall;
  logic raise;
  logic adopt;
  logic [NumPartitions-1:0] hold_back;
  logic [NumPartitions-1:0][QuotaWidth-1:0] released;
  logic [BufferWidth:0] released_total;
  logic found;
  logic reserve;

  // Count buffers still owed to each reserve in force
  always_comb begin
    total_shortfall = '0;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      shortfall[partition] = (state_q.reserve[partition] > state_q.held[partition]) ?
          state_q.reserve[partition] - state_q.held[partition] : '0;
      total_shortfall = total_shortfall + NeedWidth'(shortfall[partition]);
    end
  end

  // Take new reserves
  // A raised reserve is taken only once the free buffers cover every new reserve, and until then
  // no partition at or above its reserve gets another buffer. Otherwise a buffer held above one
  // reserve could leave another partition below its reserve with none free.
  always_comb begin
    raise = 1'b0;
    new_total_shortfall = '0;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      lowered[partition] = (reserve_i[partition] < state_q.reserve[partition]) ?
          reserve_i[partition] : state_q.reserve[partition];
      raise = raise || reserve_i[partition] > state_q.reserve[partition];
      new_shortfall[partition] = (reserve_i[partition] > state_q.held[partition]) ?
          reserve_i[partition] - state_q.held[partition] : '0;
      new_total_shortfall = new_total_shortfall + NeedWidth'(new_shortfall[partition]);
      hold_back[partition] = state_q.held[partition] >= lowered[partition];
    end
  end

  assign adopt = raise && new_total_shortfall <= NeedWidth'(state_q.free_count);

  // Decide which partitions can reserve now
  always_comb begin
    for (int partition = 0; partition < NumPartitions; partition++) begin
      can_reserve_o[partition] = enable_i && partition_enable_i[partition] &&
          (state_q.held[partition] < quota_i[partition]) &&
          !(raise && hold_back[partition]) &&
          (NeedWidth'(state_q.free_count) >
           total_shortfall - NeedWidth'(shortfall[partition]));
    end
  end

  // Hand out the lowest free buffer
  always_comb begin
    found = 1'b0;
    reserve_buffer_o = '0;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      if (!found && state_q.free[buffer]) begin
        found = 1'b1;
        reserve_buffer_o = buffer_t'(buffer);
      end
    end
  end

  // Count releases per partition
  // The counts use an adder tree, because a chain of one increment per buffer sat between the
  // loader control and the held counts.
  function automatic logic [BufferWidth:0] count_ones(input logic [NumBuffers-1:0] bits);
    logic [NumBuffers-1:0][BufferWidth:0] level;
    for (int buffer = 0; buffer < NumBuffers; buffer++) begin
      level[buffer] = (BufferWidth + 1)'(bits[buffer]);
    end
    for (int width = NumBuffers / 2; width >= 1; width = width / 2) begin
      for (int buffer = 0; buffer < width; buffer++) begin
        level[buffer] = level[2*buffer] + level[2*buffer+1];
      end
    end
    return level[0];
  endfunction

  always_comb begin
    for (int partition = 0; partition < NumPartitions; partition++) begin
      logic [NumBuffers-1:0] owned;
      for (int buffer = 0; buffer < NumBuffers; buffer++) begin
        owned[buffer] = state_q.owner[buffer] == partition_t'(partition);
      end
      released[partition] = QuotaWidth'(count_ones(release_i & owned));
    end
    released_total = count_ones(release_i);
  end

  // Update the free list and held counts
  assign reserve = reserve_valid_i && can_reserve_o[reserve_partition_i];

  always_comb begin
    state_d = state_q;
    state_d.free = state_q.free | release_i;
    for (int partition = 0; partition < NumPartitions; partition++) begin
      state_d.held[partition] = state_q.held[partition] - released[partition];
    end
    state_d.free_count = state_q.free_count + released_total;
    state_d.reserve = adopt ? reserve_i : lowered;
    if (reserve) begin
      state_d.free[reserve_buffer_o] = 1'b0;
      state_d.owner[reserve_buffer_o] = reserve_partition_i;
      state_d.held[reserve_partition_i] = state_d.held[reserve_partition_i] + QuotaWidth'(1);
      state_d.free_count = state_d.free_count - (BufferWidth + 1)'(1);
    end
  end

  pgh_tmr_reg #(
      .Width     ($bits(state_t)),
      .ResetValue(ResetState)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  assign free_o = state_q.free;
  assign held_o = state_q.held;
  assign free_count_o = state_q.free_count;

  // Reservation and release rules
  if ((NumBuffers & (NumBuffers - 1)) != 0) begin : gen_buffers_power_of_two
    $error("the release count tree needs a power-of-two buffer count");
  end

  `PGH_ASSERT(ReserveAllowed_A, reserve_valid_i |-> can_reserve_o[reserve_partition_i])
  `PGH_ASSERT(ReserveFound_A, reserve |-> found)
  `PGH_ASSERT(ReleaseHeld_A, (release_i & state_q.free) == '0)
  `PGH_ASSERT(FreeCount_A, state_q.free_count == (BufferWidth + 1)'($countones(state_q.free)))
  `PGH_ASSERT(QuotaHeld_A,
              reserve |-> state_q.held[reserve_partition_i] < quota_i[reserve_partition_i])

endmodule

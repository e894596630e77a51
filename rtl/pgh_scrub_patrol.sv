// Patrol walker and engine budget of one partition

module pgh_scrub_patrol
  import pgh_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  patrol_config_t                    config_i,
    input  logic                              rollover_i,
    // patrol reads
    output logic                              patrol_valid_o,
    input  logic                              patrol_ready_i,
    output channel_t                          patrol_channel_o,
    output nand_address_t                     patrol_address_o,
    // budget
    input  logic                              request_i,
    input  cost_t                             cost_i,
    output logic                              grant_o,
    input  logic                              take_i,
    input  logic                              refund_i,
    input  logic           [BalanceWidth-1:0] refund_amount_i,
    output logic           [BalanceWidth-1:0] balance_o,
    output logic                              pass_o,
    output logic                              tmr_mismatch_o
);

  `include "pgh_assert.svh"

  typedef struct packed {
    logic armed;
    logic booked;
    channel_t channel;
    nand_address_t address;
    logic [BalanceWidth-1:0] balance;
  } patrol_state_t;

  localparam logic [CodewordIndexWidth-1:0] LastCodeword = '1;

  patrol_state_t state_d, state_q;
  logic active;
  logic in_region;
  channel_t first_channel;
  logic [DieWidth-1:0] first_die;
  logic later_channel_found;
  channel_t later_channel;
  logic later_die_found;
  logic [DieWidth-1:0] later_die;
  channel_t offer_channel;
  nand_address_t offer;
  channel_t next_channel;
  nand_address_t following;
  logic wrap;
  logic book;
  logic [BalanceWidth-1:0] settled;
  logic [BalanceWidth-1:0] budget;

  assign budget = BalanceWidth'(config_i.budget);

  // Decide whether the region holds any codeword
  assign active = config_i.enable && config_i.budget != '0 &&
      config_i.channels != '0 && config_i.dies != '0 &&
      config_i.first_block <= config_i.last_block &&
      config_i.first_page <= config_i.last_page;

  // Find the first and the following channel and die of the region
  always_comb begin
    logic first_channel_found;
    logic first_die_found;
    first_channel_found = 1'b0;
    first_die_found = 1'b0;
    first_channel = '0;
    first_die = '0;
    later_channel_found = 1'b0;
    later_channel = '0;
    later_die_found = 1'b0;
    later_die = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (!first_channel_found && config_i.channels[c]) begin
        first_channel_found = 1'b1;
        first_channel = channel_t'(c);
      end
      if (!later_channel_found && config_i.channels[c] && channel_t'(c) > offer_channel) begin
        later_channel_found = 1'b1;
        later_channel = channel_t'(c);
      end
    end
    for (int d = 0; d < NumDies; d++) begin
      if (!first_die_found && config_i.dies[d]) begin
        first_die_found = 1'b1;
        first_die = DieWidth'(d);
      end
      if (!later_die_found && config_i.dies[d] && DieWidth'(d) > offer.die) begin
        later_die_found = 1'b1;
        later_die = DieWidth'(d);
      end
    end
  end

  // Restart at the region start when the position lies outside the region
  assign in_region = config_i.channels[state_q.channel] &&
      config_i.dies[state_q.address.die] &&
      state_q.address.block >= config_i.first_block &&
      state_q.address.block <= config_i.last_block &&
      state_q.address.page >= config_i.first_page &&
      state_q.address.page <= config_i.last_page;

  always_comb begin
    offer_channel = state_q.channel;
    offer = state_q.address;
    if (!in_region) begin
      offer_channel = first_channel;
      offer.die = first_die;
      offer.block = config_i.first_block;
      offer.page = config_i.first_page;
      offer.codeword = '0;
    end
  end

  // Step through codewords, channels, dies, pages and blocks in that order
  always_comb begin
    next_channel = offer_channel;
    following = offer;
    wrap = 1'b0;
    if (offer.codeword != LastCodeword) begin
      following.codeword = offer.codeword + 1'b1;
    end else begin
      following.codeword = '0;
      if (later_channel_found) begin
        next_channel = later_channel;
      end else begin
        next_channel = first_channel;
        if (later_die_found) begin
          following.die = later_die;
        end else begin
          following.die = first_die;
          if (offer.page != config_i.last_page) begin
            following.page = offer.page + 1'b1;
          end else begin
            following.page = config_i.first_page;
            if (offer.block != config_i.last_block) begin
              following.block = offer.block + 1'b1;
            end else begin
              following.block = config_i.first_block;
              wrap = 1'b1;
            end
          end
        end
      end
    end
  end

  assign patrol_valid_o = active;
  assign patrol_channel_o = offer_channel;
  assign patrol_address_o = offer;
  assign pass_o = patrol_valid_o && patrol_ready_i && wrap;

  // Book the cost of a waiting step when the balance covers it
  // The cost is taken here, in the cycle of the decision, and the grant is registered, so
  // the ladder's event stage never lies between the balance and its own update.
  assign book = request_i && !state_q.booked && state_q.balance >= BalanceWidth'(cost_i);

  // Book, refund, then carry at most one budget into the following window
  assign settled = state_q.balance - (book ? BalanceWidth'(cost_i) : '0) +
      (refund_i ? refund_amount_i : '0);

  always_comb begin
    state_d = state_q;
    if (patrol_valid_o && patrol_ready_i) begin
      state_d.channel = next_channel;
      state_d.address = following;
    end

    // Hold the grant until the ladder queues the step
    if (book) state_d.booked = 1'b1;
    else if (take_i) state_d.booked = 1'b0;

    // Start every time patrol is turned on with one full budget
    state_d.armed = active;
    if (!active || !state_q.armed) begin
      state_d.balance = budget;
    end else if (rollover_i) begin
      state_d.balance = budget + ((settled < budget) ? settled : budget);
    end else begin
      state_d.balance = settled;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(patrol_state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(tmr_mismatch_o)
  );

  assign grant_o   = state_q.booked;
  assign balance_o = state_q.balance;

  `PGH_ASSERT(TakeOnlyBooked, take_i |-> state_q.booked)
  `PGH_ASSERT(NoTakeWhileBooking, !(take_i && book))

endmodule

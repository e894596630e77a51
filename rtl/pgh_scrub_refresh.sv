// Refresh request queue with merging by block

module pgh_scrub_refresh
  import pgh_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  request_valid_i,
    output logic                                  request_ready_o,
    input  refresh_request_t                      request_i,
    input  logic                                  pop_i,
    output logic                                  head_valid_o,
    output refresh_entry_t                        head_o,
    output logic             [RefreshCountWidth-1:0] count_o,
    output logic                                  queued_o,
    output logic                                  dropped_o,
    output logic                                  tmr_mismatch_o
);

  `include "pgh_assert.svh"

  typedef struct packed {
    logic valid;
    refresh_entry_t entry;
  } incoming_t;

  incoming_t incoming_d, incoming_q;
  refresh_entry_t [RefreshDepth-1:0] entry_d, entry_q;
  logic [RefreshCountWidth-1:0] count_d, count_q;
  logic [RefreshDepth-1:0] match;
  logic merge;
  logic [RefreshCountWidth-1:0] kept;
  logic pop;
  logic append;
  logic incoming_mismatch, entry_mismatch, count_mismatch;

  // Take every request at once, so that a full queue never holds up the ladder
  assign request_ready_o = 1'b1;

  // Register the request
  always_comb begin
    incoming_d.valid = request_valid_i;
    incoming_d.entry = '{
        partition: request_i.partition,
        channel: request_i.channel,
        die: request_i.address.die,
        block: request_i.address.block,
        reasons: {
          request_i.reason_uncorrectable, request_i.reason_corrected, request_i.reason_step
        }
    };
  end

  pgh_tmr_reg #(
      .Width($bits(incoming_t))
  ) u_incoming (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (incoming_d),
      .q_o       (incoming_q),
      .mismatch_o(incoming_mismatch)
  );

  // Compare the incoming block with every queued one. The head is left out while it is
  // popped, so a request for that block is queued again rather than lost with the head.
  assign pop = pop_i && count_q != '0;

  always_comb begin
    for (int i = 0; i < RefreshDepth; i++) begin
      match[i] = incoming_q.valid && RefreshCountWidth'(i) < count_q && !(pop && i == 0) &&
          entry_q[i].partition == incoming_q.entry.partition &&
          entry_q[i].channel == incoming_q.entry.channel &&
          entry_q[i].die == incoming_q.entry.die && entry_q[i].block == incoming_q.entry.block;
    end
  end

  assign merge = |match;
  assign kept = count_q - RefreshCountWidth'(pop);
  assign append = incoming_q.valid && !merge && kept < RefreshCountWidth'(RefreshDepth);

  // Shift out the head, merge reasons, then append
  always_comb begin
    entry_d = entry_q;
    for (int i = 0; i < RefreshDepth; i++) begin
      if (match[i]) entry_d[i].reasons = entry_q[i].reasons | incoming_q.entry.reasons;
    end
    if (pop) begin
      for (int i = 0; i < RefreshDepth - 1; i++) entry_d[i] = entry_d[i+1];
      entry_d[RefreshDepth-1] = '0;
    end
    if (append) entry_d[kept] = incoming_q.entry;
    count_d = kept + RefreshCountWidth'(append);
  end

  pgh_tmr_reg #(
      .Width(RefreshCountWidth)
  ) u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (count_d),
      .q_o       (count_q),
      .mismatch_o(count_mismatch)
  );

  pgh_tmr_reg #(
      .Width($bits(entry_q))
  ) u_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (entry_d),
      .q_o       (entry_q),
      .mismatch_o(entry_mismatch)
  );

  assign tmr_mismatch_o = incoming_mismatch || entry_mismatch || count_mismatch;

  assign head_valid_o = count_q != '0;
  assign head_o = entry_q[0];
  assign count_o = count_q;
  assign queued_o = append;
  assign dropped_o = incoming_q.valid && !merge && !append;

  `PGH_ASSERT(OneMatch, $onehot0(match))
  `PGH_ASSERT(CountInRange, count_q <= RefreshCountWidth'(RefreshDepth))

endmodule

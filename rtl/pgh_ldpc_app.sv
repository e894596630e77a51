// LDPC APP memory and read alignment

module pgh_ldpc_app
  import pgh_pkg::*;
  import pgh_ldpc_pkg::*;
#(
    parameter int unsigned Lanes = Circulant
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // issued word
    input logic issue_valid_i,
    input word_control_t issue_i,
    input logic [Slots-1:0] read_i,
    input logic [Slots-1:0][BankAddrWidth-1:0] read_address_i,
    input logic [Slots-1:0][Lanes*LlrWidth-1:0] input_data_i,
    // write-back
    input logic [Slots-1:0] write_i,
    input logic [Slots-1:0][BankAddrWidth-1:0] write_address_i,
    input app_t [Slots-1:0][Lanes-1:0] write_data_i,
    // check-memory lookup, one cycle ahead of the aligned values
    output logic lookup_valid_o,
    output logic [LayerWidth-1:0] lookup_layer_o,
    output logic [WordIndexWidth-1:0] lookup_word_index_o,
    output logic [TableAddrWidth-1:0] lookup_address_o,
    output logic lookup_first_pass_o,
    // values in check-row order
    output logic aligned_valid_o,
    output logic aligned_first_pass_o,
    output logic [WordIndexWidth-1:0] aligned_word_index_o,
    output app_t [Slots-1:0][Lanes-1:0] aligned_o,
    // word entering the check accumulation
    output logic accumulate_valid_o,
    output logic accumulate_last_o,
    output logic [LayerWidth-1:0] accumulate_layer_o,
    output logic [TableAddrWidth-1:0] accumulate_address_o,
    output write_control_t accumulate_control_o,
    output logic [Slots-1:0][Lanes-1:0] accumulate_channel_o,
    // status
    output logic idle_o,
    output logic init_done_o,
    output ram_event_t [Slots-1:0] ram_event_o,
    output logic tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic valid;
    word_control_t control;
  } stage_t;

  stage_t [Stages-1:0] stage_d;
  stage_t [Stages-1:0] stage_q;
  app_t [Slots-1:0][Lanes-1:0] ram_data;
  logic [Slots-1:0] ram_init_done;
  logic [Slots-1:0] ram_mismatch;
  logic state_mismatch;
  logic [Slots-1:0] unused_read_valid;
  app_t [Slots-1:0][Lanes-1:0] selected;
  logic [Slots-1:0][Lanes-1:0] selected_channel;
  app_t [Slots-1:0][Lanes-1:0] selected_q;
  logic [Stages-2:0][Slots-1:0][Lanes-1:0] channel_q;

  // APP memories, one per bank
  for (genvar bank = 0; bank < Slots; bank++) begin : gen_bank
    pgh_ram_1r1w #(
        .Width       (Lanes * AppWidth),
        .Depth       (BankDepth),
        .SameWordRead(1'b0),
        .WidthScale  (Circulant / Lanes)
    ) u_ram (
        .clk_i,
        .rst_ni,
        .read_request_i (read_i[bank]),
        .read_address_i (read_address_i[bank]),
        .read_data_o    (ram_data[bank]),
        .read_valid_o   (unused_read_valid[bank]),
        .write_request_i(write_i[bank]),
        .write_address_i(write_address_i[bank]),
        .write_data_i   (write_data_i[bank]),
        .init_done_o    (ram_init_done[bank]),
        .scrub_step_i   (1'b0),
        .event_o        (ram_event_o[bank]),
        .tmr_mismatch_o (ram_mismatch[bank])
    );
  end

  // Move the word control down the pipeline. An idle cycle loads a zero control word,
  // because the word beside a low valid may never have been written.
  always_comb begin
    stage_d[0].valid   = issue_valid_i && !flush_i;
    stage_d[0].control = issue_valid_i ? issue_i : '0;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      stage_d[stage].valid   = stage_q[stage-1].valid && !flush_i;
      stage_d[stage].control = stage_q[stage-1].control;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(stage_d))
  ) u_stage (
      .clk_i,
      .rst_ni,
      .d_i       (stage_d),
      .q_o       (stage_q),
      .mismatch_o(state_mismatch)
  );

  // Take the channel LLR on a first visit and the APP otherwise. The channel sign comes
  // from the input buffer on every visit, which keeps it out of the APP word.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (!stage_q[0].control.slot_valid[slot]) begin
          selected[slot][lane] = '0;
          selected_channel[slot][lane] = 1'b0;
        end else begin
          selected[slot][lane] = stage_q[0].control.first_visit[slot] ?
              app_t'(llr_t'(input_data_i[slot][lane*LlrWidth+:LlrWidth])) : ram_data[slot][lane];
          selected_channel[slot][lane] = input_data_i[slot][lane*LlrWidth+LlrWidth-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    selected_q   <= selected;
    channel_q[0] <= selected_channel;
    for (int unsigned stage = 1; stage < Stages - 1; stage++) begin
      channel_q[stage] <= channel_q[stage-1];
    end
  end

  // Rotate each slot into check-row order
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_shift
    pgh_ldpc_shifter #(
        .Lanes       (Lanes),
        .ElementWidth(AppWidth),
        .Left        (1'b0)
    ) u_shifter (
        .clk_i,
        .rst_ni,
        .valid_i(stage_q[1].valid),
        .shift_i(stage_q[1].control.shift[slot]),
        .data_i (selected_q[slot]),
        .data_o (aligned_o[slot])
    );
  end

  assign lookup_valid_o = stage_q[2].valid;
  assign lookup_layer_o = stage_q[2].control.layer;
  assign lookup_word_index_o = stage_q[2].control.word_index;
  assign lookup_address_o = stage_q[2].control.address;
  assign lookup_first_pass_o = stage_q[2].control.first_pass;
  assign aligned_valid_o = stage_q[3].valid;
  assign aligned_first_pass_o = stage_q[3].control.first_pass;
  assign aligned_word_index_o = stage_q[3].control.word_index;
  assign accumulate_valid_o = stage_q[4].valid;
  assign accumulate_last_o = stage_q[4].control.layer_end;
  assign accumulate_layer_o = stage_q[4].control.layer;
  assign accumulate_address_o = stage_q[4].control.address;
  assign accumulate_control_o = '{
          slot_valid: stage_q[4].control.slot_valid,
          column: stage_q[4].control.column,
          shift: stage_q[4].control.shift,
          word_index: stage_q[4].control.word_index
      };
  assign accumulate_channel_o = channel_q[Stages-2];

  always_comb begin
    idle_o = 1'b1;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      idle_o &= !stage_q[stage].valid;
    end
  end

  assign init_done_o = &ram_init_done;
  assign tmr_mismatch_o = state_mismatch || (|ram_mismatch);

  `PGH_ASSERT(ReadOnlyIssued, |read_i |-> issue_valid_i)
  `PGH_ASSERT(NoWriteReadSameWord,
              !(read_i[0] && write_i[0] && read_address_i[0] == write_address_i[0]))
  `PGH_ASSERT(NoWriteReadSameWordOdd,
              !(read_i[1] && write_i[1] && read_address_i[1] == write_address_i[1]))

endmodule

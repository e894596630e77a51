// Top-level cover points

module pgh_top_cover
  import pgh_pkg::*;
  import pgh_die_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input partition_config_t [NumPartitions-1:0]       config_i,
    input completion_ring_t  [NumPartitions-1:0]       completion_ring_i,
    input logic              [NumPartitions-1:0][15:0] completion_producer_i,
    input logic              [  NumChannels-1:0]       command_valid_i,
    input logic              [  NumChannels-1:0]       command_ready_i,
    input read_command_t     [  NumChannels-1:0]       command_i,
    input logic                                        finish_valid_i,
    input logic                                        finish_ready_i,
    input slot_finish_t                                finish_i,
    input logic                                        open_valid_i,
    input logic                                        open_ready_i,
    input slot_open_t                                  open_i,
    input logic                                        retire_valid_i,
    input context_t                                    retire_context_i,
    input logic                                        axi_awvalid_i,
    input logic                                        axi_awready_i
);

  localparam int ContextSlots = 1 << ContextWidth;
  localparam int NoStep = -1;
  localparam int EventReached = 0;
  localparam int EventFinished = 1;
  localparam int EventFailed = 2;

  // Ladder steps reached, finished and failed
  covergroup cp_ladder_steps with function sample (int ladder_step, int event_kind);
    option.per_instance = 1;
    reached: coverpoint ladder_step iff (event_kind == EventReached) {bins step[] = {[0 : 9]};}
    finished: coverpoint ladder_step iff (event_kind == EventFinished) {bins step[] = {[0 : 9]};}
    failed: coverpoint ladder_step iff (event_kind == EventFailed) {bins step[] = {[0 : 8]};}
  endgroup

  // Reads of erased pages by step kind
  covergroup cp_erased_read with function sample (int read_step);
    option.per_instance = 1;
    step_kind: coverpoint read_step {
      bins hard = {0}; bins retry = {[1 : 7]}; bins soft_sense = {8};
    }
  endgroup

  // Events that the testbench reports: resets by phase of a soft sense, applies under
  // traffic by outcome, and register copy flips that met a transition by copy index
  covergroup cp_soft_reset with function sample (int reset_phase);
    option.per_instance = 1;
    phase: coverpoint reset_phase {
      bins sense_gap = {0}; bins plane = {1}; bins decode = {2}; bins bch = {3};
    }
  endgroup

  covergroup cp_apply_under_traffic with function sample (bit apply_refused);
    option.per_instance = 1;
    outcome: coverpoint apply_refused {bins accepted = {0}; bins refused = {1};}
  endgroup

  covergroup cp_tmr_flip_transition with function sample (int flipped_copy);
    option.per_instance = 1;
    copy_index: coverpoint flipped_copy {bins copy[] = {[0 : 2]};}
  endgroup

  cp_soft_reset soft_reset = new();
  cp_apply_under_traffic apply_outcome = new();
  cp_tmr_flip_transition flip_transition = new();
  cp_ladder_steps ladder_steps = new();

  function automatic void note_soft_reset(input int reset_phase);
    soft_reset.sample(reset_phase);
  endfunction

  function automatic void note_apply(input bit refused);
    apply_outcome.sample(refused);
  endfunction

  function automatic void note_flip_transition(input int copy);
    flip_transition.sample(copy);
  endfunction
  cp_erased_read erased_read = new();

  int last_step_q[ContextSlots];
  int slot_partition_q[ContextSlots];
  int slots_open_q[NumPartitions];
  logic [NumPartitions-1:0] slots_full;
  logic [NumPartitions-1:0] ring_full;
  logic write_stall;

  // Whether the die model holds an erased page at the address
  function automatic bit erased_page(input int channel, input nand_address_t address);
    logic [31:0] word = address_word(channel, address);
    return !page_image.exists(word) || page_image[word] == '1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (last_step_q[c]) begin
        last_step_q[c] = NoStep;
        slot_partition_q[c] = -1;
      end
      foreach (slots_open_q[p]) slots_open_q[p] = 0;
    end else begin
      // Read commands and the steps they leave
      for (int c = 0; c < NumChannels; c++) begin
        if (command_valid_i[c] && command_ready_i[c]) begin
          automatic int context_index = int'(command_i[c].context_id);
          automatic int step = int'(command_i[c].step);
          ladder_steps.sample(step, EventReached);
          if (last_step_q[context_index] != NoStep && last_step_q[context_index] != step)
            ladder_steps.sample(last_step_q[context_index], EventFailed);
          last_step_q[context_index] = step;
          if (erased_page(c, command_i[c].request.address)) erased_read.sample(step);
        end
      end
      if (finish_valid_i && finish_ready_i) begin
        ladder_steps.sample(int'(finish_i.step), EventFinished);
        last_step_q[int'(finish_i.context_id)] = NoStep;
      end

      // Slots held per partition
      if (open_valid_i && open_ready_i) begin
        slot_partition_q[int'(open_i.context_id)] = int'(open_i.partition);
        slots_open_q[int'(open_i.partition)]++;
      end
      if (retire_valid_i && slot_partition_q[int'(retire_context_i)] >= 0) begin
        slots_open_q[slot_partition_q[int'(retire_context_i)]]--;
        slot_partition_q[int'(retire_context_i)] = -1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPartitions; p++) begin
      slots_full[p] = config_i[p].region_size != '0 &&
          slots_open_q[p] >= int'(config_i[p].region_size);
      ring_full[p] = completion_producer_i[p] - completion_ring_i[p].consumer ==
          16'(1 << completion_ring_i[p].size_log2);
    end
  end
  assign write_stall = axi_awvalid_i && !axi_awready_i;

  cp_completion_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_full != '0);

  cp_write_stall_slots_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_stall && slots_full != '0);

endmodule

// Bind the cover points into every build of the top-level testbench
bind pgh_top pgh_top_cover u_top_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .config_i             (config_active),
    .completion_ring_i    (completion_ring),
    .completion_producer_i(completion_producer),
    .command_valid_i      (command_valid),
    .command_ready_i      (command_ready),
    .command_i            (command),
    .finish_valid_i       (finish_valid),
    .finish_ready_i       (finish_ready),
    .finish_i             (finish),
    .open_valid_i         (open_valid),
    .open_ready_i         (open_ready),
    .open_i               (open),
    .retire_valid_i       (retire_valid),
    .retire_context_i     (retire_context),
    .axi_awvalid_i        (axi_awvalid_o),
    .axi_awready_i        (axi_awready_i)
);

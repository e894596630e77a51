// Engine load stream

module pgh_llr_load
  import pgh_pkg::*;
#(
    parameter int unsigned Lanes   = Circulant,
    parameter int unsigned Buffers = NumBuffers
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  buffer_t                                     buffer_i,
    input  decode_job_t                                 job_i,
    input  lut_step_t                                   lut_i,
    output logic                                        idle_o,
    output logic                                        active_o,
    output buffer_t                                     buffer_o,
    output logic                                        read_o,
    output logic                                        read_soft_o,
    output column_t                                     column_o,
    input  logic        [       Buffers-1:0][Lanes-1:0] plane0_i,
    input  logic        [       Buffers-1:0][Lanes-1:0] plane1_i,
    input  logic        [       Buffers-1:0]            read_valid_i,
    input  logic        [       Buffers-1:0]            uncorrectable_i,
    output logic                                        load_valid_o,
    input  logic                                        load_ready_i,
    output logic                                        load_first_o,
    output logic                                        load_last_o,
    output decode_job_t                                 load_job_o,
    output logic        [Lanes*LlrWidth-1:0]            load_llr_o,
    output logic                                        load_error_o,
    output logic                                        release_o,
    output logic                                        tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned FlightWidth = 2;
  localparam column_t LastColumn = column_t'(NumColumns - 1);
  localparam column_t EndColumn = column_t'(NumColumns);
  localparam int unsigned BufferBits = $clog2(Buffers);

  typedef struct packed {
    logic                   active;
    buffer_t                buffer;
    logic                   soft_step;
    column_t                column;
    logic [FlightWidth-1:0] in_flight;
    logic                   read_valid;
    logic                   read_first;
    logic                   read_last;
    logic                   data_valid;
    logic                   data_first;
    logic                   data_last;
    logic                   data_error;
    logic                   error_seen;
    decode_job_t            job;
  } control_t;

  typedef struct packed {
    logic             first;
    logic             last;
    logic             error;
    logic [Lanes-1:0] plane1;
    logic [Lanes-1:0] plane0;
  } entry_t;

  control_t control_d, control_q;
  lut_step_t lut_q;
  logic control_mismatch;
  logic fifo_mismatch;
  logic [Lanes-1:0] plane0_q, plane1_q;
  entry_t push_entry, pop_entry;
  logic push, push_ready, pop;
  logic [FifoCountWidth-1:0] fifo_count;
  logic issue;
  logic [BufferBits-1:0] selected;

  // Issue column reads while the FIFO has room for them
  assign issue = control_q.active && (control_q.column != EndColumn) &&
      ((FifoCountWidth'(control_q.in_flight) + fifo_count) < FifoCountWidth'(FifoDepth));
  assign push = control_q.data_valid;
  assign pop = load_valid_o && load_ready_i;
  assign selected = control_q.buffer[BufferBits-1:0];

  always_comb begin
    control_d = control_q;

    // Follow the reads through the RAM
    control_d.read_valid = issue;
    control_d.read_first = control_q.column == '0;
    control_d.read_last = control_q.column == LastColumn;
    control_d.data_valid = control_q.read_valid;
    control_d.data_first = control_q.read_first;
    control_d.data_last = control_q.read_last;
    control_d.data_error = control_q.read_valid && uncorrectable_i[selected];
    control_d.in_flight = control_q.in_flight + FlightWidth'(issue) - FlightWidth'(push);
    if (issue) begin
      control_d.column = control_q.column + column_t'(1);
    end
    if (push) begin
      control_d.error_seen = control_q.error_seen || control_q.data_error;
    end

    // Finish on the last column taken by the engine
    if (pop && pop_entry.last) begin
      control_d.active = 1'b0;
    end

    // Start a load
    if (start_i) begin
      control_d.active = 1'b1;
      control_d.buffer = buffer_i;
      control_d.soft_step = job_i.step == StepSoft;
      control_d.column = '0;
      control_d.error_seen = 1'b0;
      control_d.job = job_i;
    end
  end

  pgh_tmr_reg #(
      .Width($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Capture the buffer word and the step LUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_q <= '0;
      plane0_q <= '0;
      plane1_q <= '0;
    end else begin
      if (start_i) begin
        lut_q <= lut_i;
      end
      if (control_q.read_valid) begin
        plane0_q <= plane0_i[selected];
        plane1_q <= control_q.soft_step ? plane1_i[selected] : '0;
      end
    end
  end

  assign push_entry.first  = control_q.data_first;
  assign push_entry.last   = control_q.data_last;
  assign push_entry.error  = control_q.error_seen || control_q.data_error;
  assign push_entry.plane1 = plane1_q;
  assign push_entry.plane0 = plane0_q;

  // Queue the planes with the framing flags voted, because an upset last flag would release a
  // buffer early
  localparam int unsigned FlagBits = $bits(entry_t) - 2 * Lanes;

  pgh_fifo #(
      .Width    ($bits(entry_t)),
      .Depth    (FifoDepth),
      .VotedBits(FlagBits)
  ) u_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (push),
      .push_ready_o  (push_ready),
      .push_data_i   (push_entry),
      .pop_valid_o   (load_valid_o),
      .pop_ready_i   (load_ready_i),
      .pop_data_o    (pop_entry),
      .count_o       (fifo_count),
      .tmr_mismatch_o(fifo_mismatch)
  );

  // Map each lane through the LUT
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      load_llr_o[lane*LlrWidth+:LlrWidth] = lut_q[{pop_entry.plane1[lane], pop_entry.plane0[lane]}];
    end
  end

  // Show last only beside valid
  assign load_first_o = pop_entry.first;
  assign load_last_o = load_valid_o && pop_entry.last;
  assign tmr_mismatch_o = control_mismatch || fifo_mismatch;
  assign load_error_o = pop_entry.error;
  assign load_job_o = control_q.job;
  assign release_o = pop && pop_entry.last;
  assign idle_o = !control_q.active;
  assign active_o = control_q.active;
  assign buffer_o = control_q.buffer;
  assign read_o = issue;
  assign read_soft_o = control_q.soft_step;
  assign column_o = control_q.column;

  // Stream rules
  `PGH_ASSERT(StartIdle_A, start_i |-> !control_q.active)
  `PGH_ASSERT(PushRoom_A, push |-> push_ready)
  `PGH_ASSERT(ReadReturned_A, control_q.read_valid |-> read_valid_i[selected])
  `PGH_ASSERT(StreamWhileActive_A, load_valid_o |-> control_q.active)
  `PGH_ASSERT(ColumnInRange_A, issue |-> control_q.column < column_t'(NumColumns))
  `PGH_ASSERT_STABLE(LoadStable_A, load_valid_o, load_ready_i, {
                     load_first_o, load_last_o, load_job_o, load_llr_o, load_error_o})

endmodule

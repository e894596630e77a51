// Engine load stream properties

module pgh_llr_load_props
  import pgh_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned FifoDepth = 4,
    parameter int unsigned FlightWidth = 2,
    localparam int unsigned PointerWidth = $clog2(FifoDepth),
    localparam int unsigned CountWidth = $clog2(FifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input buffer_t buffer_i,
    input logic idle_o,
    input logic active_o,
    input buffer_t buffer_o,
    input logic release_o,
    input logic tmr_mismatch_o,
    input column_t column,
    input logic [FlightWidth-1:0] in_flight,
    input logic read_valid,
    input logic read_last,
    input logic data_valid,
    input logic data_last,
    input logic [FifoDepth-1:0] entry_last,
    input logic [PointerWidth-1:0] head,
    input logic [PointerWidth-1:0] tail,
    input logic [CountWidth-1:0] count,
    input logic fifo_active,
    input logic load_last_o
);

  localparam column_t EndColumn = column_t'(NumColumns);

  // Follow each load from its start to its release
  logic loading_q;
  buffer_t buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q <= 1'b0;
      buffer_q  <= '0;
    end else begin
      if (start_i) begin
        loading_q <= 1'b1;
        buffer_q  <= buffer_i;
      end else if (release_o) begin
        loading_q <= 1'b0;
      end
    end
  end

  // Count the last columns in flight and queued. The slot is a variable of its own because
  // read_slang turns a sized cast inside the index into x.
  logic [2:0] lasts;
  logic [2:0] queued_lasts;
  logic [PointerWidth-1:0] slot;
  logic [PointerWidth-1:0] newest;

  always_comb begin
    queued_lasts = '0;
    slot = head;
    for (int i = 0; i < FifoDepth; i++) begin
      if (CountWidth'(i) < count) begin
        queued_lasts = queued_lasts + 3'(entry_last[slot]);
      end
      slot = slot + 1'b1;
    end
    lasts  = queued_lasts + 3'(read_valid && read_last) + 3'(data_valid && data_last);
    newest = tail - 1'b1;
  end

  // Start in reset
  logic initialized = 1'b0;

  always @(posedge clk_i) initialized <= 1'b1;

  always_comb begin
    if (!initialized) begin
      InitialReset : assume (!rst_ni);
    end
  end

  // Start only an idle loader
  always_comb begin
    if (rst_ni) begin
      StartIdle : assume (!start_i || idle_o);
    end
  end

  // Check one release per load, of the loaded buffer
  always_comb begin
    if (rst_ni) begin
      ActiveWhileLoading : assert (active_o == loading_q && idle_o == !loading_q);
      if (release_o) begin
        ReleaseWhileLoading : assert (loading_q);
        ReleaseLoadedBuffer : assert (buffer_o == buffer_q);
      end
      if (active_o) begin
        BufferKept : assert (buffer_o == buffer_q);
      end
      NoMismatch : assert (!tmr_mismatch_o);
    end
  end

  // Check the read pipeline and the FIFO
  always_comb begin
    if (rst_ni) begin
      ColumnRange : assert (column <= EndColumn);
      InFlight : assert (int'(in_flight) == int'(read_valid) + int'(data_valid));
      Room : assert (int'(in_flight) + int'(count) <= FifoDepth);
      CountRange : assert (int'(count) <= FifoDepth);
      TailFollowsHead : assert (tail == head + PointerWidth'(count));
      LastFromHead : assert (load_last_o == (count != '0 && entry_last[head]));
      LastOnce : assert (lasts <= 3'd1);
      if (data_valid && data_last) begin
        NothingAfterData : assert (!read_valid);
      end
      if (queued_lasts != '0) begin
        NothingAfterQueued : assert (!read_valid && !data_valid && entry_last[newest]);
      end
      if (active_o) begin
        LastAtEnd : assert ((lasts == 3'd1) == (column == EndColumn));
      end else begin
        IdleEmpty : assert (!read_valid && !data_valid && count == '0);
      end
      if (!fifo_active) begin
        FifoStarting : assert (!active_o && count == '0);
      end
    end
  end

  // Reach a streamed column
  always_comb begin
    if (rst_ni) begin
      CoverQueued : cover (active_o && count == CountWidth'(FifoDepth));
    end
  end

endmodule

bind pgh_llr_load pgh_llr_load_props #(
    .Lanes      (Lanes),
    .FifoDepth  (FifoDepth),
    .FlightWidth(FlightWidth)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .buffer_i(buffer_i),
    .idle_o(idle_o),
    .active_o(active_o),
    .buffer_o(buffer_o),
    .release_o(release_o),
    .tmr_mismatch_o(tmr_mismatch_o),
    .column(control_q.column),
    .in_flight(control_q.in_flight),
    .read_valid(control_q.read_valid),
    .read_last(control_q.read_last),
    .data_valid(control_q.data_valid),
    .data_last(control_q.data_last),
    .entry_last({
      u_fifo.gen_voted.entries_q[3][FlagBits-2],
      u_fifo.gen_voted.entries_q[2][FlagBits-2],
      u_fifo.gen_voted.entries_q[1][FlagBits-2],
      u_fifo.gen_voted.entries_q[0][FlagBits-2]
    }),
    .head(u_fifo.pointers_q.head),
    .tail(u_fifo.pointers_q.tail),
    .count(u_fifo.pointers_q.count),
    .fifo_active(u_fifo.pointers_q.active),
    .load_last_o(load_last_o)
);

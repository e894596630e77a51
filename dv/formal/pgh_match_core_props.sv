// Matcher core properties

module pgh_match_core_props
  import pgh_pkg::*;
#(
    parameter int unsigned Channels = 3,
    parameter int unsigned Engines = 2,
    parameter int unsigned ValueWidth = 4,
    parameter int unsigned StepWidth = 4,
    localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned EngineIndexWidth = (Engines > 1) ? $clog2(Engines) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [ChannelIndexWidth-1:0] start_index_i,
    input logic [Channels-1:0][Engines-1:0] request_i,
    input logic [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_i,
    input logic done_o,
    input logic [Channels-1:0] accept_valid_o,
    input logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine_o,
    input logic tmr_mismatch_o,
    input logic busy,
    input logic [StepWidth-1:0] step,
    input logic [Engines-1:0] granted,
    input logic [Engines-1:0][ChannelIndexWidth-1:0] holder
);

  localparam int unsigned ElapsedWidth = 5;
  localparam int unsigned DoneDelay = PassSteps + 1;

  typedef logic [Channels-1:0][Engines-1:0] request_t;

  // Track the decision in flight
  logic pending_q;
  logic [ElapsedWidth-1:0] elapsed_q;
  logic [ElapsedWidth-1:0] passes_q;
  logic started_q;
  logic busy_q;
  logic [Engines-1:0][ChannelIndexWidth-1:0] holder_q;
  logic [Engines-1:0] granted_q;
  logic [ChannelIndexWidth-1:0] start_index_q;
  request_t request_q;
  logic [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_q;
  logic [Engines-1:0] moved;

  always_comb begin
    for (int j = 0; j < Engines; j++) begin
      moved[j] = busy_q && !started_q && (holder[j] != holder_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      elapsed_q <= '0;
      passes_q <= '0;
      started_q <= 1'b0;
      busy_q <= 1'b0;
      holder_q <= '0;
      granted_q <= '0;
      start_index_q <= '0;
      request_q <= '0;
      value_q <= '0;
    end else begin
      started_q <= start_i;
      busy_q <= busy;
      holder_q <= holder;
      granted_q <= granted;
      start_index_q <= start_index_i;
      request_q <= request_i;
      value_q <= value_i;
      if (start_i) begin
        pending_q <= 1'b1;
        elapsed_q <= ElapsedWidth'(1);
        passes_q  <= '0;
      end else if (pending_q) begin
        elapsed_q <= elapsed_q + 1'b1;
        if (|moved) passes_q <= passes_q + 1'b1;
        if (done_o) pending_q <= 1'b0;
      end
    end
  end

  // Start in reset
  logic initialized = 1'b0;

  always @(posedge clk_i) initialized <= 1'b1;

  always_comb begin
    if (!initialized) begin
      InitialReset : assume (!rst_ni);
    end
  end

  // Keep to the input protocol
  always_comb begin
    if (rst_ni) begin
      StartWhenIdle : assume (!start_i || !busy);
      StartIndexRange : assume (!start_i || (int'(start_index_i) < Channels));
      if (busy) begin
        InputsStable :
        assume (request_i == request_q && value_i == value_q && start_index_i == start_index_q);
      end
    end
  end

  // Check grants and accepts
  for (genvar j = 0; j < Engines; j++) begin : gen_engine
    always_comb begin
      if (rst_ni) begin
        if (busy && granted[j]) begin
          HolderInRange : assert (int'(holder[j]) < Channels);
          HolderRequested : assert (request_i[holder[j]][j]);
        end
        if (moved[j]) begin
          PassToRequester : assert (granted[j] && request_i[holder[j]][j]);
          PassBeforeDone : assert (step <= StepWidth'(PassSteps) && step != '0);
        end
        if (busy && !started_q) begin
          GrantKept : assert (granted[j] == granted_q[j]);
        end
        if (!busy_q && !started_q) begin
          HolderIdle : assert (holder[j] == holder_q[j]);
        end
      end
    end
  end

  for (genvar i = 0; i < Channels; i++) begin : gen_channel
    always_comb begin
      if (rst_ni && accept_valid_o[i]) begin
        AcceptAtDone : assert (done_o);
        AcceptEngineRange : assert (int'(accept_engine_o[i]) < Engines);
        AcceptRequested : assert (request_i[i][accept_engine_o[i]]);
        AcceptHeld : assert (granted[accept_engine_o[i]] && int'(holder[accept_engine_o[i]]) == i);
      end
    end

    for (genvar k = i + 1; k < Channels; k++) begin : gen_pair
      always_comb begin
        if (rst_ni && accept_valid_o[i] && accept_valid_o[k]) begin
          AcceptDistinct : assert (accept_engine_o[i] != accept_engine_o[k]);
        end
      end
    end
  end

  // Check the passing bound
  always_comb begin
    if (rst_ni) begin
      BusyOnlyWhenStarted : assert (!busy || pending_q);
      if (pending_q) begin
        Elapsed : assert (elapsed_q <= ElapsedWidth'(DoneDelay));
        StepFollowsElapsed : assert (!busy || int'(step) + 1 == int'(elapsed_q));
        PassCount : assert (passes_q <= ElapsedWidth'(PassSteps));
        DoneOnTime : assert (done_o == (elapsed_q == ElapsedWidth'(DoneDelay)));
        DoneInPeriod : assert (!done_o || elapsed_q <= ElapsedWidth'(DecisionPeriod));
      end else begin
        IdleNotDone : assert (!done_o && !busy);
      end
      NoMismatch : assert (!tmr_mismatch_o);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_ni) begin
      CoverPass : cover (|moved);
      CoverFullMatch : cover (done_o && $countones(accept_valid_o) == Engines);
      CoverWrapChain : cover (moved[0] && !request_i[2][0] && holder_q[0] == 1 && holder[0] == 0);
    end
  end

  // Reach a chain of passes where more than two engines allow one
  if (Engines > 2) begin : gen_chain_cover
    always_comb begin
      if (rst_ni) begin
        CoverLaterStep : cover (|moved && step >= StepWidth'(3));
      end
    end
  end

endmodule

bind pgh_match_core pgh_match_core_props #(
    .Channels  (Channels),
    .Engines   (Engines),
    .ValueWidth(ValueWidth),
    .StepWidth ($bits(state_q.step))
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .start_index_i  (start_index_i),
    .request_i      (request_i),
    .value_i        (value_i),
    .done_o         (done_o),
    .accept_valid_o (accept_valid_o),
    .accept_engine_o(accept_engine_o),
    .tmr_mismatch_o (tmr_mismatch_o),
    .busy           (state_q.busy),
    .step           (state_q.step),
    .granted        (state_q.granted),
    .holder         (state_q.holder)
);

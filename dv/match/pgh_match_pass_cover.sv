// Matcher grant pass cover points

module pgh_match_pass_cover #(
    parameter int unsigned Channels = pgh_pkg::NumChannels,
    parameter int unsigned Engines = pgh_pkg::NumEngines,
    localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic [Channels-1:0][Engines-1:0] request_i,
    input logic [Channels-1:0][Engines-1:0] passes_i,
    input logic [Engines-1:0][ChannelIndexWidth-1:0] receiver_i
);

  // Find a pass across the ring wrap over a channel that never requested the engine
  // The channels passed over lie above the sender or below the receiver.
  logic wrap_unrequested;

  always_comb begin
    wrap_unrequested = 1'b0;
    for (int i = 0; i < Channels; i++) begin
      for (int j = 0; j < Engines; j++) begin
        if (advance_i && passes_i[i][j] && int'(receiver_i[j]) < i) begin
          for (int k = 0; k < Channels; k++) begin
            if ((k > i || k < int'(receiver_i[j])) && !request_i[k][j]) wrap_unrequested = 1'b1;
          end
        end
      end
    end
  end

  cp_match_pass_wrap_unrequested :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wrap_unrequested);

endmodule

bind pgh_match_core pgh_match_pass_cover #(
    .Channels(Channels),
    .Engines (Engines)
) u_pass_cover (
    .clk_i,
    .rst_ni,
    .advance_i (state_q.busy && !done_o),
    .request_i,
    .passes_i  (passes),
    .receiver_i(receiver)
);

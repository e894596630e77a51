// Matcher core formal top

module pgh_match_core_formal
  import pgh_pkg::*;
#(
    parameter int unsigned Channels = 3,
    parameter int unsigned Engines = 2,
    parameter int unsigned ValueWidth = 4,
    localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned EngineIndexWidth = (Engines > 1) ? $clog2(Engines) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [ChannelIndexWidth-1:0] start_index_i,
    input logic [Channels-1:0][Engines-1:0] request_i,
    input logic signed [Channels-1:0][Engines-1:0][ValueWidth-1:0] value_i
);

  logic done;
  logic [Channels-1:0] accept_valid;
  logic [Channels-1:0][EngineIndexWidth-1:0] accept_engine;
  logic tmr_mismatch;

  pgh_match_core #(
      .Channels  (Channels),
      .Engines   (Engines),
      .ValueWidth(ValueWidth)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .start_index_i  (start_index_i),
      .request_i      (request_i),
      .value_i        (value_i),
      .done_o         (done),
      .accept_valid_o (accept_valid),
      .accept_engine_o(accept_engine),
      .tmr_mismatch_o (tmr_mismatch)
  );

endmodule

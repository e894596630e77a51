// Single-port RAM stand-in for proofs

module pgh_ram_1p
  import pgh_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned SegmentWidth = 64,
    parameter bit Scrub = 1'b0,
    parameter int unsigned WidthScale = 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     request_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] address_i,
    input  logic [        Width-1:0] write_data_i,
    output logic [        Width-1:0] read_data_o,
    output logic                     read_valid_o,
    output logic                     init_done_o,
    input  logic                     scrub_step_i,
    output ram_event_t               event_o,
    output logic                     tmr_mismatch_o
);

  // Return a read one cycle later with no data, because the buffer ownership under proof never
  // looks at the contents
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_o <= 1'b0;
    end else begin
      read_valid_o <= request_i && !write_i;
    end
  end

  assign read_data_o = '0;
  assign init_done_o = 1'b1;
  assign event_o = '0;
  assign tmr_mismatch_o = 1'b0;

endmodule

// Two-port storage array

module pgh_ram_array_1r1w #(
    parameter int unsigned Width = 72,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    read_request_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       Width-1:0] read_data_o,
    input  logic                    write_request_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       Width-1:0] write_data_i
);

  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] read_data_q;

  // Read the old word on an address collision
  always_ff @(posedge clk_i) begin
    if (write_request_i) begin
      words_q[write_address_i] <= write_data_i;
    end
    if (read_request_i) begin
      read_data_q <= words_q[read_address_i];
    end
  end

  assign read_data_o = read_data_q;

endmodule

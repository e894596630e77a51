// Single-port storage array

module pgh_ram_array_1p #(
    parameter int unsigned Width = 72,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    request_i,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] address_i,
    input  logic [       Width-1:0] write_data_i,
    output logic [       Width-1:0] read_data_o
);

  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] read_data_q;

  // Access the array
  always_ff @(posedge clk_i) begin
    if (request_i && write_i) begin
      words_q[address_i] <= write_data_i;
    end
    if (request_i && !write_i) begin
      read_data_q <= words_q[address_i];
    end
  end

  assign read_data_o = read_data_q;

endmodule

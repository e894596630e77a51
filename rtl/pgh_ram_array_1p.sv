// Single-port storage array

module pgh_ram_array_1p #(
    parameter int unsigned Width = 72,
    parameter int unsigned Depth = 64,
    parameter int unsigned WidthScale = 1,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    request_i,
    input  logic                    write_i,
    input  logic [AddressWidth-1:0] address_i,
    input  logic [       Width-1:0] write_data_i,
    output logic [       Width-1:0] read_data_o
);

  // Declared here so that testbenches can reach the words by one name
  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] read_data_q;

  // Macro catalog (area in square microns)
  localparam int unsigned Kinds = 9;
  localparam int unsigned KindDepth[Kinds] = '{64, 256, 256, 512, 512, 512, 1024, 1024, 2048};
  localparam int unsigned KindWidth[Kinds] = '{64, 48, 64, 16, 32, 64, 32, 64, 64};
  localparam int unsigned KindArea[Kinds] = '{
      50490,
      70850,
      93181,
      45310,
      79720,
      150103,
      140183,
      263947,
      491634
  };

  // Pick the tiling of least macro area
  function automatic int unsigned cheapest_kind();
    int unsigned best = 0;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < Kinds; kind++) begin
      int unsigned rows = (Depth + KindDepth[kind] - 1) / KindDepth[kind];
      int unsigned columns = (Width + KindWidth[kind] - 1) / KindWidth[kind];
      int unsigned area = rows * columns * KindArea[kind];
      if (area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Decide as the array would at WidthScale times its width, so that a narrowed build keeps
  // the macros of the full one instead of turning them into flops.
  function automatic bit full_width_macros();
    return Width * Depth * WidthScale > 4096;
  endfunction

`ifdef PGH_SRAM_MACROS
  localparam bit UseMacros = full_width_macros();
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
    localparam int unsigned Kind = cheapest_kind();
    localparam int unsigned TileDepth = KindDepth[Kind];
    localparam int unsigned TileWidth = KindWidth[Kind];
    localparam int unsigned TileAddressWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] padded_write_data;
    logic [Rows-1:0][Columns*TileWidth-1:0] row_read_data;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;

    // Split the address into row and tile address
    if (Rows > 1) begin : gen_row
      assign row = RowWidth'(address_i >> TileAddressWidth);
    end else begin : gen_single_row
      assign row = '0;
    end

    assign padded_write_data = (Columns * TileWidth)'(write_data_i);

    // Remember the row of the last read for the output select
    always_ff @(posedge clk_i) begin
      if (request_i && !write_i) begin
        read_row_q <= row;
      end
    end

    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : gen_row_tiles
      for (genvar column = 0; column < Columns; column++) begin : gen_column_tiles
        logic tile_request;
        logic [TileAddressWidth-1:0] tile_address;
        logic [TileWidth-1:0] tile_write_data;
        logic [TileWidth-1:0] tile_read_data;

        assign tile_request = request_i && (row == RowWidth'(tile_row));
        assign tile_address = TileAddressWidth'(address_i);
        assign tile_write_data = padded_write_data[column*TileWidth+:TileWidth];
        assign row_read_data[tile_row][column*TileWidth+:TileWidth] = tile_read_data;

        case (Kind)
          0: begin : gen_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          1: begin : gen_256x48
            RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          2: begin : gen_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          3: begin : gen_512x16
            RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          4: begin : gen_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          5: begin : gen_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          6: begin : gen_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          7: begin : gen_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          8: begin : gen_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_request),
                .A_WEN      (write_i),
                .A_REN      (!write_i),
                .A_ADDR     (tile_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_read_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          default:
          begin : gen_unknown
            $error("pgh_ram_array_1p: no macro kind %0d", Kind);
          end
        endcase
      end
    end

    assign read_data_o = row_read_data[read_row_q][Width-1:0];

  end else begin : gen_flops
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
  end

  `include "pgh_assert.svh"

  // Access rules
  // The port takes one request and its direction, so a read and a write in one cycle cannot be
  // asked for. Only an unknown direction would enable both of them in a macro, and only a
  // four-state simulator sees it. Collisions of the functional and sweep accesses are checked
  // where pgh_ram_1p shares the port.
  `PGH_ASSERT_KNOWN(RequestKnown, request_i)
  `PGH_ASSERT(OneAccessKnown, request_i |-> !$isunknown({write_i, address_i}))

`ifndef SYNTHESIS
  bit [Depth-1:0] written_q;

  // Mark the words written since reset, as every wrapper clears its array after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (request_i && write_i) begin
      written_q[address_i] <= 1'b1;
    end
  end

  // A word read before its first write is random after power-up but zero in a two-state
  // simulator, where SECDED takes it for clean data
  `PGH_ASSERT(ReadWrittenWord, request_i && !write_i |-> written_q[address_i])
`endif

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(AddressInRange, request_i |-> 32'(address_i) < Depth)
  end

endmodule

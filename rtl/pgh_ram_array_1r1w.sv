// Two-port storage array

module pgh_ram_array_1r1w #(
    parameter int unsigned Width = 72,
    parameter int unsigned Depth = 64,
    parameter bit SameWordRead = 1'b1,
    parameter int unsigned WidthScale = 1,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    read_request_i,
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       Width-1:0] read_data_o,
    input  logic                    write_request_i,
    input  logic [AddressWidth-1:0] write_address_i,
    input  logic [       Width-1:0] write_data_i
);

  // Declared here so that testbenches can reach the words by one name
  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] read_data_q;

  // Macro catalog (area in square microns)
  localparam int unsigned Kinds = 6;
  localparam int unsigned KindDepth[Kinds] = '{64, 256, 256, 512, 512, 1024};
  localparam int unsigned KindWidth[Kinds] = '{32, 16, 32, 16, 32, 32};
  localparam int unsigned KindArea[Kinds] = '{52621, 57521, 96267, 88482, 150651, 264168};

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
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic macro_write;
    logic [AddressWidth-1:0] macro_write_address;
    logic [Width-1:0] macro_write_data;
    logic [Width-1:0] macro_read_data;

    if (SameWordRead) begin : gen_hold
      logic pending_write_q;
      logic [AddressWidth-1:0] pending_address_q;
      logic [Width-1:0] pending_data_q;
      logic forward_q;
      logic [Width-1:0] forward_data_q;

      // The macros have no collision handling, so each write is held for one cycle before it
      // reaches them, and a read of the held word takes it from the hold register instead.
      // This keeps the old-word result of a read that meets a write to the same address.
      // The hold flops have no reset, because the array has none. The one write they may
      // issue after power-up lands before the clearing sweep of the wrapper ends.
      always_ff @(posedge clk_i) begin
        pending_write_q <= write_request_i;
        if (write_request_i) begin
          pending_address_q <= write_address_i;
          pending_data_q <= write_data_i;
        end
      end

      // Remember whether the read hit the held write
      always_ff @(posedge clk_i) begin
        if (read_request_i) begin
          forward_q <= pending_write_q && pending_address_q == read_address_i;
        end
        if (read_request_i && pending_write_q && pending_address_q == read_address_i) begin
          forward_data_q <= pending_data_q;
        end
      end

      assign macro_write = pending_write_q;
      assign macro_write_address = pending_address_q;
      assign macro_write_data = pending_data_q;
      assign read_data_o = forward_q ? forward_data_q : macro_read_data;
    end else begin : gen_direct
      // Write straight through, because the wrapper never reads the word it writes
      assign macro_write = write_request_i;
      assign macro_write_address = write_address_i;
      assign macro_write_data = write_data_i;
      assign read_data_o = macro_read_data;
    end

    // Split the addresses into row and tile address
    if (Rows > 1) begin : gen_row
      assign read_row  = RowWidth'(read_address_i >> TileAddressWidth);
      assign write_row = RowWidth'(macro_write_address >> TileAddressWidth);
    end else begin : gen_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    assign padded_write_data = (Columns * TileWidth)'(macro_write_data);

    // Remember the row of the last read
    always_ff @(posedge clk_i) begin
      if (read_request_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar tile_row = 0; tile_row < Rows; tile_row++) begin : gen_row_tiles
      for (genvar column = 0; column < Columns; column++) begin : gen_column_tiles
        logic tile_read;
        logic tile_write;
        logic [TileAddressWidth-1:0] tile_read_address;
        logic [TileAddressWidth-1:0] tile_write_address;
        logic [TileWidth-1:0] tile_write_data;
        logic [TileWidth-1:0] tile_read_data;
        logic [TileWidth-1:0] unused_write_port_data;

        assign tile_read = read_request_i && (read_row == RowWidth'(tile_row));
        assign tile_write = macro_write && (write_row == RowWidth'(tile_row));
        assign tile_read_address = TileAddressWidth'(read_address_i);
        assign tile_write_address = TileAddressWidth'(macro_write_address);
        assign tile_write_data = padded_write_data[column*TileWidth+:TileWidth];
        assign row_read_data[tile_row][column*TileWidth+:TileWidth] = tile_read_data;

        case (Kind)
          0: begin : gen_64x32
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk_i),
                .A_MEN (tile_write),
                .A_WEN (1'b1),
                .A_REN (1'b0),
                .A_ADDR(tile_write_address),
                .A_DIN (tile_write_data),
                .A_DLY (1'b1),
                .A_DOUT(unused_write_port_data),
                .B_CLK (clk_i),
                .B_MEN (tile_read),
                .B_WEN (1'b0),
                .B_REN (1'b1),
                .B_ADDR(tile_read_address),
                .B_DIN ('0),
                .B_DLY (1'b1),
                .B_DOUT(tile_read_data)
            );
          end
          1: begin : gen_256x16
            RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_write),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (tile_write_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_write_port_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (tile_read),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (tile_read_address),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_read_data),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          2: begin : gen_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_write),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (tile_write_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_write_port_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (tile_read),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (tile_read_address),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_read_data),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          3: begin : gen_512x16
            RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_write),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (tile_write_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_write_port_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (tile_read),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (tile_read_address),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_read_data),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          4: begin : gen_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_write),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (tile_write_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_write_port_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (tile_read),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (tile_read_address),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_read_data),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          5: begin : gen_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (tile_write),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (tile_write_address),
                .A_DIN      (tile_write_data),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_write_port_data),
                .A_BM       ('1),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (tile_read),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (tile_read_address),
                .B_DIN      ('0),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_read_data),
                .B_BM       ('0),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          default:
          begin : gen_unknown
            $error("pgh_ram_array_1r1w: no macro kind %0d", Kind);
          end
        endcase
      end
    end

    assign macro_read_data = row_read_data[read_row_q][Width-1:0];

  end else begin : gen_flops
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
  end

  `include "pgh_assert.svh"

  // Access rules
  `PGH_ASSERT_KNOWN(ReadRequestKnown, read_request_i)
  `PGH_ASSERT_KNOWN(WriteRequestKnown, write_request_i)

`ifndef SYNTHESIS
  bit [Depth-1:0] written_q;

  // Mark the words written since reset, as every wrapper clears its array after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (write_request_i) begin
      written_q[write_address_i] <= 1'b1;
    end
  end

  // A word read before its first write is random after power-up but zero in a two-state
  // simulator, where SECDED takes it for clean data. A write in the same cycle does not count,
  // because the read returns the old word.
  `PGH_ASSERT(ReadWrittenWord, read_request_i |-> written_q[read_address_i])
`endif

  // Without the write hold a macro must never read the word it writes
  if (!SameWordRead) begin : gen_no_same_word_read
    `PGH_ASSERT(NoSameWordRead,
                !(read_request_i && write_request_i && read_address_i == write_address_i))
  end

  if (Depth < 2 ** AddressWidth) begin : gen_address_range
    `PGH_ASSERT(ReadAddressInRange, read_request_i |-> 32'(read_address_i) < Depth)
    `PGH_ASSERT(WriteAddressInRange, write_request_i |-> 32'(write_address_i) < Depth)
  end

endmodule

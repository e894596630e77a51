// Behavioural models of the SRAM macros

// Single-port core
module pgh_sram_model_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    clk_i,
    input  logic                    enable_i,
    input  logic                    write_i,
    input  logic                    read_i,
    input  logic [AddressWidth-1:0] address_i,
    input  logic [       Width-1:0] write_data_i,
    input  logic [       Width-1:0] mask_i,
    input  logic                    delay_i,
    input  logic                    bist_i,
    output logic [       Width-1:0] read_data_o
);

  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] read_data_q;
  logic [Width-1:0] merged;

  assign merged = (words_q[address_i] & ~mask_i) | (write_data_i & mask_i);

  // Write through on a write with read enabled, as the datasheet gives
  always_ff @(posedge clk_i) begin
    if (enable_i && write_i) begin
      words_q[address_i] <= merged;
      if (read_i) begin
        read_data_q <= merged;
      end
    end else if (enable_i && read_i) begin
      read_data_q <= words_q[address_i];
    end
  end

  assign read_data_o = read_data_q;

  // Check the tie-offs
  always_ff @(posedge clk_i) begin
    if (enable_i && (delay_i !== 1'b1 || bist_i !== 1'b0)) begin
      $error("SRAM model: delay must be tied high and BIST off");
    end
  end

endmodule

// Two-port core without collision handling
module pgh_sram_model_2p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddressWidth = $clog2(Depth)
) (
    input  logic                    a_clk_i,
    input  logic                    a_enable_i,
    input  logic                    a_write_i,
    input  logic                    a_read_i,
    input  logic [AddressWidth-1:0] a_address_i,
    input  logic [       Width-1:0] a_write_data_i,
    input  logic [       Width-1:0] a_mask_i,
    input  logic                    a_delay_i,
    input  logic                    a_bist_i,
    output logic [       Width-1:0] a_read_data_o,
    input  logic                    b_clk_i,
    input  logic                    b_enable_i,
    input  logic                    b_write_i,
    input  logic                    b_read_i,
    input  logic [AddressWidth-1:0] b_address_i,
    input  logic [       Width-1:0] b_write_data_i,
    input  logic [       Width-1:0] b_mask_i,
    input  logic                    b_delay_i,
    input  logic                    b_bist_i,
    output logic [       Width-1:0] b_read_data_o
);

  logic [Width-1:0] words_q[Depth];
  logic [Width-1:0] a_read_data_q;
  logic [Width-1:0] b_read_data_q;
  logic a_writes;
  logic b_writes;
  logic a_reads;
  logic b_reads;
  logic same_address;

  // Run both ports from the A clock, as every instance ties both clocks together
  assign a_writes = a_enable_i && a_write_i;
  assign b_writes = b_enable_i && b_write_i;
  assign a_reads = a_enable_i && a_read_i && !a_write_i;
  assign b_reads = b_enable_i && b_read_i && !b_write_i;
  assign same_address = a_address_i == b_address_i;

  // Return undefined data when one port reads the word the other writes
  always_ff @(posedge a_clk_i) begin
    if (a_writes) begin
      words_q[a_address_i] <= (words_q[a_address_i] & ~a_mask_i) | (a_write_data_i & a_mask_i);
    end
    if (b_writes) begin
      words_q[b_address_i] <= (words_q[b_address_i] & ~b_mask_i) | (b_write_data_i & b_mask_i);
    end
    if (a_reads) begin
      a_read_data_q <= (b_writes && same_address) ? 'x : words_q[a_address_i];
    end
    if (b_reads) begin
      b_read_data_q <= (a_writes && same_address) ? 'x : words_q[b_address_i];
    end
  end

  assign a_read_data_o = a_read_data_q;
  assign b_read_data_o = b_read_data_q;

  logic unused_clock;
  assign unused_clock = b_clk_i;

  // Check the tie-offs
  always_ff @(posedge a_clk_i) begin
    if ((a_enable_i || b_enable_i) && (a_delay_i !== 1'b1 || b_delay_i !== 1'b1 ||
                                       a_bist_i !== 1'b0 || b_bist_i !== 1'b0)) begin
      $error("SRAM model: delay must be tied high and BIST off");
    end
  end

endmodule

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 5:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(64),
      .Width(64)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_256x48_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [47:0] A_DIN,
    input  logic        A_DLY,
    output logic [47:0] A_DOUT,
    input  logic [47:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [47:0] A_BIST_DIN,
    input  logic [47:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(256),
      .Width(48)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(256),
      .Width(64)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_512x16_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic [15:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(512),
      .Width(16)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(512),
      .Width(32)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(512),
      .Width(64)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(1024),
      .Width(32)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(1024),
      .Width(64)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [10:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [10:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  pgh_sram_model_1p #(
      .Depth(2048),
      .Width(64)
  ) u_core (
      .clk_i       (A_CLK),
      .enable_i    (A_MEN),
      .write_i     (A_WEN),
      .read_i      (A_REN),
      .address_i   (A_ADDR),
      .write_data_i(A_DIN),
      .mask_i      (A_BM),
      .delay_i     (A_DLY),
      .bist_i      (A_BIST_EN),
      .read_data_o (A_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule

module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  pgh_sram_model_2p #(
      .Depth(64),
      .Width(32)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      ('1),
      .a_delay_i     (A_DLY),
      .a_bist_i      (1'b0),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      ('1),
      .b_delay_i     (B_DLY),
      .b_bist_i      (1'b0),
      .b_read_data_o (B_DOUT)
  );

endmodule

module RM_IHPSG13_2P_256x16_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic [15:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [15:0] B_DIN,
    input  logic        B_DLY,
    output logic [15:0] B_DOUT,
    input  logic [15:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [15:0] B_BIST_DIN,
    input  logic [15:0] B_BIST_BM
);

  pgh_sram_model_2p #(
      .Depth(256),
      .Width(16)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      (A_BM),
      .a_delay_i     (A_DLY),
      .a_bist_i      (A_BIST_EN),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      (B_BM),
      .b_delay_i     (B_DLY),
      .b_bist_i      (B_BIST_EN),
      .b_read_data_o (B_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  pgh_sram_model_2p #(
      .Depth(256),
      .Width(32)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      (A_BM),
      .a_delay_i     (A_DLY),
      .a_bist_i      (A_BIST_EN),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      (B_BM),
      .b_delay_i     (B_DLY),
      .b_bist_i      (B_BIST_EN),
      .b_read_data_o (B_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule

module RM_IHPSG13_2P_512x16_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic [15:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [15:0] B_DIN,
    input  logic        B_DLY,
    output logic [15:0] B_DOUT,
    input  logic [15:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [15:0] B_BIST_DIN,
    input  logic [15:0] B_BIST_BM
);

  pgh_sram_model_2p #(
      .Depth(512),
      .Width(16)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      (A_BM),
      .a_delay_i     (A_DLY),
      .a_bist_i      (A_BIST_EN),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      (B_BM),
      .b_delay_i     (B_DLY),
      .b_bist_i      (B_BIST_EN),
      .b_read_data_o (B_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  pgh_sram_model_2p #(
      .Depth(512),
      .Width(32)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      (A_BM),
      .a_delay_i     (A_DLY),
      .a_bist_i      (A_BIST_EN),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      (B_BM),
      .b_delay_i     (B_DLY),
      .b_bist_i      (B_BIST_EN),
      .b_read_data_o (B_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 9:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 9:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  pgh_sram_model_2p #(
      .Depth(1024),
      .Width(32)
  ) u_core (
      .a_clk_i       (A_CLK),
      .a_enable_i    (A_MEN),
      .a_write_i     (A_WEN),
      .a_read_i      (A_REN),
      .a_address_i   (A_ADDR),
      .a_write_data_i(A_DIN),
      .a_mask_i      (A_BM),
      .a_delay_i     (A_DLY),
      .a_bist_i      (A_BIST_EN),
      .a_read_data_o (A_DOUT),
      .b_clk_i       (B_CLK),
      .b_enable_i    (B_MEN),
      .b_write_i     (B_WEN),
      .b_read_i      (B_REN),
      .b_address_i   (B_ADDR),
      .b_write_data_i(B_DIN),
      .b_mask_i      (B_BM),
      .b_delay_i     (B_DLY),
      .b_bist_i      (B_BIST_EN),
      .b_read_data_o (B_DOUT)
  );

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule

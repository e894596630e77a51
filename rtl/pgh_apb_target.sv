// APB4 register target

module pgh_apb_target
  import pgh_pkg::*;
#(
    parameter int unsigned IndexWidth = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [             3:0] apb_pstrb_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    // register side
    output logic [  IndexWidth-1:0] index_o,
    input  logic                    refuse_i,
    input  logic [ApbDataWidth-1:0] read_data_i,
    output logic                    write_o,
    output logic                    tmr_mismatch_o
);

  `include "pgh_assert.svh"

  localparam int unsigned DecodedWidth = IndexWidth + 2;

  if (DecodedWidth > ApbAddrWidth) begin : gen_bad_index
    $error("pgh_apb_target: the word index is wider than the address");
  end

  logic access;
  logic respond;
  logic access_error;
  logic pready_q;
  logic [ApbDataWidth-1:0] prdata_q;
  logic pslverr_q;

  // Decode the word index
  assign access = apb_psel_i && apb_penable_i;
  assign respond = access && !pready_q;
  assign index_o = apb_paddr_i[DecodedWidth-1:2];
  assign access_error = refuse_i || apb_paddr_i[1:0] != 2'b00 ||
      (apb_pwrite_i && apb_pstrb_i != 4'hF);

  // Answer after one wait state so that the read mux is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q <= '0;
    end else if (respond) begin
      prdata_q <= (apb_pwrite_i || access_error) ? '0 : read_data_i;
    end
  end

  // Vote the response flags, because an early PREADY would complete a write with the
  // PSLVERR of the previous access
  pgh_tmr_reg #(
      .Width(2)
  ) u_response (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({respond, respond ? access_error : pslverr_q}),
      .q_o       ({pready_q, pslverr_q}),
      .mismatch_o(tmr_mismatch_o)
  );

  assign apb_pready_o = pready_q;
  assign apb_prdata_o = prdata_q;
  assign apb_pslverr_o = pslverr_q;
  assign write_o = access && pready_q && apb_pwrite_i && !pslverr_q;

  // Only the window's own offsets are decoded
  if (DecodedWidth < ApbAddrWidth) begin : gen_unused_address
    logic unused_address;
    assign unused_address = ^apb_paddr_i[ApbAddrWidth-1:DecodedWidth];
  end

  `PGH_ASSERT_KNOWN(ApbSelectKnown, apb_psel_i)
  `PGH_ASSERT(ApbStableAddress, access && !apb_pready_o |=> $stable(apb_paddr_i) && $stable
                                (apb_pwrite_i))

endmodule

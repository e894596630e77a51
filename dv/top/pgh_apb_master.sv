// APB4 register master

module pgh_apb_master
  import pgh_pkg::*;
#(
    parameter int unsigned TimeoutCycles = 1000
) (
    input  logic                    clk_i,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    output logic [             3:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic                    pready_i,
    input  logic [ApbDataWidth-1:0] prdata_i,
    input  logic                    pslverr_i
);

  int   transfers = 0;
  int   errors = 0;
  int   timeouts = 0;
  logic last_error = 1'b0;
  logic [2:0] protection = '0;
  bit hold_select = 1'b0;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // Run one transfer and sample the inputs on the falling edge, where they have settled
  task automatic transfer(input logic write, input logic [ApbAddrWidth-1:0] address,
                          input logic [ApbDataWidth-1:0] write_data, input logic [3:0] strobe,
                          input bit at_once, output logic [ApbDataWidth-1:0] read_data,
                          output logic error);
    int waited;
    if (!at_once) @(posedge clk_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= address;
    pwdata_o <= write ? write_data : '0;
    pstrb_o <= write ? strobe : '0;
    pprot_o <= protection;
    @(posedge clk_i);
    penable_o <= 1'b1;

    // Wait for the completer
    waited = 0;
    @(negedge clk_i);
    while (!pready_i && waited < TimeoutCycles) begin
      @(negedge clk_i);
      waited++;
    end
    if (!pready_i) begin
      timeouts++;
      $display("[%0t] APB: no PREADY for address %h within %0d cycles", $time, address,
               TimeoutCycles);
    end
    read_data = prdata_i;
    error = pslverr_i;
    @(posedge clk_i);
    psel_o <= hold_select;
    penable_o <= 1'b0;
    transfers++;
    if (error) errors++;
    last_error = error;
  endtask

  task automatic write(input logic [ApbAddrWidth-1:0] address, input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    logic error;
    transfer(1'b1, address, data, 4'hF, 1'b0, unused, error);
  endtask

  // Start a write in the current cycle, which must follow a rising edge
  task automatic write_now(input logic [ApbAddrWidth-1:0] address,
                           input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    logic error;
    transfer(1'b1, address, data, 4'hF, 1'b1, unused, error);
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
    logic error;
    transfer(1'b0, address, '0, 4'h0, 1'b0, data, error);
  endtask

endmodule

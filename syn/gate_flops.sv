// Storage primitives of the cell models for Verilator

// The sequential UDPs of the SG13G2 cell models lose a rising output in Verilator 5.052
// when the data input falls on the same clock edge, as it does behind another flop. The
// gate-level top build swaps these modules in for the UDPs, with the same port order.

// Take the active-low reset of the cell, so that every flop on one reset net shares one
// trigger in Verilator instead of waiting on an inverter of its own
module pgh_gate_dff_r (
    output logic q,
    input  logic notifier,
    input  logic clk,
    input  logic d,
    input  logic reset_n,
    input  logic xcr
);

  logic unused;
  assign unused = notifier ^ xcr;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) q <= 1'b0;
    else q <= d;
  end

endmodule

// Set wins over reset
module pgh_gate_dff_sr_1 (
    output logic q,
    input  logic notifier,
    input  logic clk,
    input  logic d,
    input  logic set,
    input  logic reset,
    input  logic xcr
);

  logic unused;
  assign unused = notifier ^ xcr;

  always_ff @(posedge clk or posedge set or posedge reset) begin
    if (set) q <= 1'b1;
    else if (reset) q <= 1'b0;
    else q <= d;
  end

endmodule

module pgh_gate_latch (
    output logic q,
    input  logic notifier,
    input  logic enable,
    input  logic d
);

  logic unused;
  assign unused = notifier;

  always_latch begin
    if (enable) q <= d;
  end

endmodule

module pgh_gate_latch_r (
    output logic q,
    input  logic notifier,
    input  logic enable,
    input  logic d,
    input  logic reset
);

  logic unused;
  assign unused = notifier;

  always_latch begin
    if (reset) q <= 1'b0;
    else if (enable) q <= d;
  end

endmodule

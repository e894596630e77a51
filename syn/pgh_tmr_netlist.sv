// TMR netlist test design

module pgh_tmr_netlist #(
    parameter int unsigned LengthWidth = 4,
    parameter int unsigned PointerDepth = 24,
    parameter int unsigned SettingsWidth = 12,
    localparam int unsigned PointerWidth = $clog2(PointerDepth),
    localparam int unsigned PhaseWidth = 2,
    localparam int unsigned NumRegisters = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [  LengthWidth-1:0] length_i,
    input  logic                     step_i,
    input  logic                     abort_i,
    input  logic                     load_i,
    input  logic [ PointerWidth-1:0] pointer_i,
    input  logic                     write_i,
    input  logic [SettingsWidth-1:0] settings_i,
    output logic [   PhaseWidth-1:0] phase_o,
    output logic [  LengthWidth-1:0] remaining_o,
    output logic                     error_o,
    output logic [ PointerWidth-1:0] pointer_o,
    output logic [SettingsWidth-1:0] settings_o,
    output logic                     flag_o,
    output logic [ NumRegisters-1:0] mismatch_o
);

  `include "pgh_assert.svh"

  typedef enum logic [PhaseWidth-1:0] {
    Idle  = 2'd0,
    Run   = 2'd1,
    Drain = 2'd2,
    Done  = 2'd3
  } phase_e;

  typedef struct packed {
    phase_e phase;
    logic [LengthWidth-1:0] remaining;
    logic error;
  } control_t;

  localparam control_t ControlReset = '{phase: Idle, remaining: '1, error: 1'b0};

  control_t control_d;
  control_t control_q;
  logic [PointerWidth-1:0] pointer_d;
  logic [PointerWidth-1:0] pointer_q;
  logic [SettingsWidth-1:0] settings_d;
  logic [SettingsWidth-1:0] settings_q;
  logic flag_d;
  logic flag_q;

  // Sequence the control phases
  always_comb begin
    control_d = control_q;
    unique case (control_q.phase)
      Idle: begin
        if (start_i) begin
          control_d.phase = Run;
          control_d.remaining = length_i;
          control_d.error = 1'b0;
        end
      end

      Run: begin
        if (abort_i) begin
          control_d.phase = Drain;
          control_d.error = 1'b1;
        end else if (step_i) begin
          if (control_q.remaining == '0) begin
            control_d.phase = Drain;
          end else begin
            control_d.remaining = control_q.remaining - 1'b1;
          end
        end
      end

      Drain: begin
        if (step_i) begin
          control_d.phase = Done;
        end
      end

      Done: begin
        control_d.phase = Idle;
      end

      default: begin
        control_d.phase = Idle;
      end
    endcase
  end

  pgh_tmr_reg #(
      .Width     ($bits(control_t)),
      .ResetValue(ControlReset)
  ) u_control (
      .clk_i,
      .rst_ni,
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(mismatch_o[0])
  );

  // Advance a wrapping pointer
  always_comb begin
    pointer_d = pointer_q;
    if (load_i) begin
      pointer_d = pointer_i;
    end else if (step_i) begin
      pointer_d = (pointer_q == PointerWidth'(PointerDepth - 1)) ? '0 : pointer_q + 1'b1;
    end
  end

  pgh_tmr_reg #(
      .Width(PointerWidth)
  ) u_pointer (
      .clk_i,
      .rst_ni,
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .mismatch_o(mismatch_o[1])
  );

  // Hold the settings between writes
  assign settings_d = write_i ? settings_i : settings_q;

  pgh_tmr_reg #(
      .Width(SettingsWidth)
  ) u_settings (
      .clk_i,
      .rst_ni,
      .d_i       (settings_d),
      .q_o       (settings_q),
      .mismatch_o(mismatch_o[2])
  );

  // Flag a step while running
  assign flag_d = step_i && (control_q.phase == Run);

  pgh_tmr_reg #(
      .Width(1)
  ) u_flag (
      .clk_i,
      .rst_ni,
      .d_i       (flag_d),
      .q_o       (flag_q),
      .mismatch_o(mismatch_o[3])
  );

  assign phase_o = control_q.phase;
  assign remaining_o = control_q.remaining;
  assign error_o = control_q.error;
  assign pointer_o = pointer_q;
  assign settings_o = settings_q;
  assign flag_o = flag_q;

  `PGH_ASSERT_KNOWN(MismatchKnown, mismatch_o)

endmodule

// TMR copy upset writer

// Each writer is bound into the module whose state it flips and is called from the upset DPI
// helper through its scope. A write through an exported function lets Verilator evaluate the
// logic behind the flipped bits only after a call, where a signal opened for writing through
// VPI would be evaluated again at every time step. Each writer takes the sizes of its module,
// because Verilator gives an upward reference the type of one instance unless the writer is
// specialized with them.

module pgh_upset_copy_writer #(
    parameter int unsigned Width = 1
);

  export "DPI-C" function upset_write_copy;

  // Flip one or two bits of the copy
  function automatic void upset_write_copy(input int first, input int second);
    pgh_tmr_copy.copy_q[first] = !pgh_tmr_copy.copy_q[first];
    if (second >= 0) begin
      pgh_tmr_copy.copy_q[second] = !pgh_tmr_copy.copy_q[second];
    end
  endfunction

endmodule

bind pgh_tmr_copy pgh_upset_copy_writer #(.Width(Width)) u_upset_writer ();

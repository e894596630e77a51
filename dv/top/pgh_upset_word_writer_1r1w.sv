// Two-port array upset writer

module pgh_upset_word_writer_1r1w #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
);

  export "DPI-C" function upset_write_word_1r1w;
  export "DPI-C" function upset_read_word_1r1w;

  // Flip one or two bits of one stored word
  function automatic void upset_write_word_1r1w(input int word, input int first, input int second);
    pgh_ram_array_1r1w.words_q[word][first] = !pgh_ram_array_1r1w.words_q[word][first];
    if (second >= 0) begin
      pgh_ram_array_1r1w.words_q[word][second] = !pgh_ram_array_1r1w.words_q[word][second];
    end
  endfunction

  // Name the word that the next rising edge reads, or -1
  function automatic int upset_read_word_1r1w();
    return pgh_ram_array_1r1w.read_request_i ? int'(pgh_ram_array_1r1w.read_address_i) : -1;
  endfunction

endmodule

bind pgh_ram_array_1r1w pgh_upset_word_writer_1r1w #(
    .Width(Width),
    .Depth(Depth)
) u_upset_writer_1r1w ();

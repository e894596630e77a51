// Storage arrays on the SRAM macro models

module pgh_ram_macro_bench #(
    parameter string Name = "array",
    parameter int unsigned Width = 40,
    parameter int unsigned Depth = 600,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned Operations = 3000,
    parameter int unsigned Seed = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned AddressWidth = $clog2(Depth);

  logic request;
  logic write;
  logic [AddressWidth-1:0] address;
  logic both;
  logic [AddressWidth-1:0] write_address;
  logic [Width-1:0] write_data;
  logic [Width-1:0] read_data;
  logic [Width-1:0] expected_q[Depth];
  logic [Width-1:0] pending_q;
  logic pending_valid_q;
  int mismatches;
  logic started;

  // Device under test
  if (TwoPort) begin : gen_dut
    pgh_ram_array_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_array (
        .clk_i,
        .rst_ni         (started),
        .read_request_i (request && (!write || both)),
        .read_address_i (address),
        .read_data_o    (read_data),
        .write_request_i(request && write),
        .write_address_i(write_address),
        .write_data_i   (write_data)
    );
  end else begin : gen_dut
    logic unused_write_address;
    assign unused_write_address = ^write_address;

    pgh_ram_array_1p #(
        .Width(Width),
        .Depth(Depth)
    ) u_array (
        .clk_i,
        .rst_ni      (started),
        .request_i   (request),
        .write_i     (write),
        .address_i   (address),
        .write_data_i(write_data),
        .read_data_o (read_data)
    );
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Compare every read one cycle later, expecting the old word on a collision
  always_ff @(posedge clk_i) begin
    if (!started) begin
      mismatches <= 0;
    end
    pending_valid_q <= request && (!write || both);
    if (request && (!write || both)) begin
      pending_q <= expected_q[address];
    end
    if (request && write) begin
      expected_q[write_address] <= write_data;
    end
    if (started && pending_valid_q && read_data !== pending_q) begin
      mismatches <= mismatches + 1;
      if (mismatches < 5) begin
        $display("[%s] read %h, expected %h", Name, read_data, pending_q);
      end
    end
  end

  initial begin
    done_o = 1'b0;
    started = 1'b0;
    passed_o = 0;
    failed_o = 0;
    request = 1'b0;
    write = 1'b0;
    address = '0;
    both = 1'b0;
    write_address = '0;
    write_data = '0;
    void'($urandom(Seed));
    @(negedge clk_i);
    started = 1'b1;

    // Fill every word
    for (int word = 0; word < Depth; word++) begin
      @(negedge clk_i);
      request = 1'b1;
      write = 1'b1;
      address = AddressWidth'(word);
      write_address = AddressWidth'(word);
      write_data = random_word();
    end
    $display("[%s] filled %0d words", Name, Depth);

    // Mix random reads and writes over every row of tiles, often on a few words only
    for (int operation = 0; operation < Operations; operation++) begin
      int window;
      window = ($urandom_range(3) == 0) ? 3 : Depth;
      @(negedge clk_i);
      request = $urandom_range(3) != 0;
      write = $urandom_range(1) == 1;
      both = TwoPort && ($urandom_range(1) == 1);
      address = AddressWidth'($urandom_range(window - 1));
      write_address = both ? AddressWidth'($urandom_range(window - 1)) : address;
      write_data = random_word();
    end
    @(negedge clk_i);
    request = 1'b0;
    repeat (3) @(negedge clk_i);

    if (mismatches == 0) begin
      passed_o = 1;
      $display("[%s] PASS %0d operations", Name, Operations);
    end else begin
      failed_o = 1;
      $display("[%s] FAIL %0d mismatches", Name, mismatches);
    end
    done_o = 1'b1;
  end

endmodule

module tb_pgh_ram_macros;

  localparam int unsigned Benches = 4;

  logic clk;
  logic [Benches-1:0] done;
  int passed[Benches];
  int failed[Benches];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pgh_ram_macro_bench #(
      .Name("1p 74x1152"),
      .Width(1152),
      .Depth(74),
      .TwoPort(1'b0),
      .Seed(3)
  ) u_wide_1p (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  pgh_ram_macro_bench #(
      .Name("1p 600x40"),
      .Width(40),
      .Depth(600),
      .TwoPort(1'b0),
      .Seed(5)
  ) u_deep_1p (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  pgh_ram_macro_bench #(
      .Name("1r1w 74x1296"),
      .Width(1296),
      .Depth(74),
      .TwoPort(1'b1),
      .Seed(7)
  ) u_wide_1r1w (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  pgh_ram_macro_bench #(
      .Name("1r1w 1100x20"),
      .Width(20),
      .Depth(1100),
      .TwoPort(1'b1),
      .Seed(9)
  ) u_deep_1r1w (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  // Sum the results
  initial begin
    int total_passed;
    int total_failed;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int bench = 0; bench < Benches; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("0 passed, %0d failed", Benches);
    $fatal(1, "watchdog expired");
  end

endmodule

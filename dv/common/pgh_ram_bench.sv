// RAM wrapper bench

module pgh_ram_bench #(
    parameter string Name = "ram",
    parameter int unsigned Width = 40,
    parameter int unsigned Depth = 24,
    parameter int unsigned SegmentWidth = 16,
    parameter bit TwoPort = 1'b0,
    parameter int unsigned Operations = 2000,
    parameter int unsigned Seed = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned AddressWidth = $clog2(Depth);
  localparam int unsigned SegmentBits = (Width < SegmentWidth) ? Width : SegmentWidth;
  localparam int unsigned NumSegments = (Width + SegmentBits - 1) / SegmentBits;
  localparam int unsigned CheckWidth = $clog2(SegmentBits + $clog2(SegmentBits + 1) + 1) + 1;
  localparam int unsigned StoredWidth = Width + NumSegments * CheckWidth;
  localparam int unsigned RandomWidth = ((StoredWidth + 31) / 32) * 32;
  localparam int unsigned CollisionAddress = 5;

  typedef logic [Width-1:0] data_t;
  typedef logic [StoredWidth-1:0] stored_t;

  logic rst_n;
  logic read_request;
  logic [AddressWidth-1:0] read_address;
  logic write_request;
  logic [AddressWidth-1:0] write_address;
  data_t write_data;
  data_t read_data;
  logic read_valid;
  logic init_done;
  logic scrub_enable;
  pgh_pkg::ram_event_t ram_event;
  logic mismatch;

  // Device under test
  if (TwoPort) begin : gen_ram
    pgh_ram_1r1w #(
        .Width       (Width),
        .Depth       (Depth),
        .SegmentWidth(SegmentWidth),
        .Scrub       (1'b1)
    ) u_ram (
        .clk_i,
        .rst_ni             (rst_n),
        .read_request_i     (read_request),
        .read_address_i     (read_address),
        .read_data_o        (read_data),
        .read_valid_o       (read_valid),
        .write_request_i    (write_request),
        .write_address_i    (write_address),
        .write_data_i       (write_data),
        .init_done_o        (init_done),
        .scrub_step_i       (scrub_enable),
        .event_o            (ram_event),
        .tmr_mismatch_o     (mismatch)
    );
  end else begin : gen_ram
    pgh_ram_1p #(
        .Width       (Width),
        .Depth       (Depth),
        .SegmentWidth(SegmentWidth),
        .Scrub       (1'b1)
    ) u_ram (
        .clk_i,
        .rst_ni             (rst_n),
        .request_i          (read_request || write_request),
        .write_i            (write_request),
        .address_i          (write_request ? write_address : read_address),
        .write_data_i       (write_data),
        .read_data_o        (read_data),
        .read_valid_o       (read_valid),
        .init_done_o        (init_done),
        .scrub_step_i       (scrub_enable),
        .event_o            (ram_event),
        .tmr_mismatch_o     (mismatch)
    );
  end

  // Reference contents and event counts
  data_t expected[Depth];
  int corrected_count;
  int uncorrectable_count;
  int pass_count;
  int mismatch_count;
  int event_address;
  int errors;
  logic read_pending;
  data_t read_expected;

  // Errors reported per RAM kind: one-port or two-port, narrow or wide
  localparam int Kind = (TwoPort ? 1 : 0) + (Width >= 256 ? 2 : 0);

  covergroup cp_ram_error with function sample (int ram_kind, bit double_error);
    option.per_instance = 1;
    single_bit: coverpoint ram_kind iff (!double_error) {
      bins narrow_1p = {0};
      bins narrow_1r1w = {1};
      bins wide_1p = {2};
      bins wide_1r1w = {3};
    }
    double_bit: coverpoint ram_kind iff (double_error) {
      bins narrow_1p = {0};
      bins narrow_1r1w = {1};
      bins wide_1p = {2};
      bins wide_1r1w = {3};
    }
  endgroup

  cp_ram_error ram_error_cover = new();

  initial begin
    forever begin
      @(negedge clk_i);
      if (ram_event.corrected) ram_error_cover.sample(Kind, 1'b0);
      if (ram_event.uncorrectable) ram_error_cover.sample(Kind, 1'b1);
      if (ram_event.corrected) corrected_count++;
      if (ram_event.uncorrectable) uncorrectable_count++;
      if (ram_event.scrub_pass) pass_count++;
      if (mismatch) mismatch_count++;
      if (ram_event.corrected || ram_event.uncorrectable) event_address = int'(ram_event.address);
    end
  end

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("[%s] error at %0t: %s", Name, $time, message);
    end
  endfunction

  function automatic void finish_test(input string test);
    if (errors == 0) begin
      passed_o++;
      $display("[%s] %s: pass", Name, test);
    end else begin
      failed_o++;
      $display("[%s] %s: FAIL (%0d errors)", Name, test, errors);
    end
    errors = 0;
  endfunction

  function automatic logic [RandomWidth-1:0] random_bits();
    logic [RandomWidth-1:0] bits;
    for (int i = 0; i < RandomWidth; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  function automatic data_t random_data();
    return data_t'(random_bits());
  endfunction

  // Backdoor into the storage array
  function automatic stored_t peek(input int address);
    return gen_ram.u_ram.u_array.words_q[address];
  endfunction

  function automatic void poke(input int address, input stored_t word);
    gen_ram.u_ram.u_array.words_q[address] = word;
  endfunction

  function automatic void flip(input int address, input int bit_index);
    stored_t word;
    word = peek(address);
    word[bit_index] = !word[bit_index];
    poke(address, word);
  endfunction

  // Bit k of segment s, data bits first, then its check bits
  function automatic int segment_bit(input int segment, input int k);
    int data_bits;
    data_bits = Width - segment * SegmentBits;
    if (data_bits > SegmentBits) data_bits = SegmentBits;
    if (k < data_bits) return segment * SegmentBits + k;
    return Width + segment * CheckWidth + k - data_bits;
  endfunction

  function automatic int segment_size(input int segment);
    int data_bits;
    data_bits = Width - segment * SegmentBits;
    if (data_bits > SegmentBits) data_bits = SegmentBits;
    return data_bits + CheckWidth;
  endfunction

  // Clock one cycle and check the read issued in it
  task automatic tick();
    @(posedge clk_i);
    @(negedge clk_i);
    #1;
    check(read_valid == read_pending, $sformatf(
          "read_valid %0b, expected %0b", read_valid, read_pending));
    if (read_pending && read_valid) begin
      check(read_data == read_expected, $sformatf(
            "read data %h, expected %h", read_data, read_expected));
    end
    read_pending  = 1'b0;
    read_request  = 1'b0;
    write_request = 1'b0;
  endtask

  function automatic void issue_read(input int address);
    read_request  = 1'b1;
    read_address  = AddressWidth'(address);
    read_pending  = 1'b1;
    read_expected = expected[address];
  endfunction

  function automatic void issue_write(input int address, input data_t data);
    write_request = 1'b1;
    write_address = AddressWidth'(address);
    write_data = data;
    expected[address] = data;
  endfunction

  task automatic read_word(input int address);
    issue_read(address);
    tick();
  endtask

  task automatic write_word(input int address, input data_t data);
    issue_write(address, data);
    tick();
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic read_all();
    for (int a = 0; a < Depth; a++) read_word(a);
  endtask

  // Reset with garbage in the array, then count the sweep
  task automatic reset_and_sweep();
    int cycles;
    rst_n = 1'b0;
    read_pending = 1'b0;
    idle(1);
    check(!init_done, "init_done high in reset");
    check(!read_valid, "read_valid high in reset");
    for (int a = 0; a < Depth; a++) begin
      poke(a, stored_t'(random_bits()));
      expected[a] = '0;
    end
    idle(2);
    rst_n  = 1'b1;
    cycles = 0;
    while (!init_done && cycles < 4 * Depth) begin
      tick();
      cycles++;
    end
    check(cycles == Depth, $sformatf("sweep took %0d cycles, expected %0d", cycles, Depth));
    for (int a = 0; a < Depth; a++) begin
      check(peek(a) == '0, $sformatf("word %0d not cleared", a));
    end
  endtask

  task automatic test_init();
    int corrected_before;
    int uncorrectable_before;
    reset_and_sweep();
    corrected_before = corrected_count;
    uncorrectable_before = uncorrectable_count;
    read_all();
    check(corrected_count == corrected_before && uncorrectable_count == uncorrectable_before,
          "ECC event after the sweep");
    finish_test("init sweep clears every word");
  endtask

  // Random reads and writes, collisions included on the two-port RAM
  task automatic test_random(input int count);
    int corrected_before;
    int uncorrectable_before;
    int kind;
    int window;
    corrected_before = corrected_count;
    uncorrectable_before = uncorrectable_count;
    scrub_enable = 1'b1;
    for (int n = 0; n < count; n++) begin
      kind   = $urandom_range(9);
      window = ($urandom_range(3) == 0) ? 4 : Depth;
      if (kind < 4) begin
        issue_read($urandom_range(window - 1));
      end else if (kind < 8) begin
        issue_write($urandom_range(window - 1), random_data());
      end else if (kind == 8 && TwoPort) begin
        issue_read($urandom_range(window - 1));
        issue_write($urandom_range(window - 1), random_data());
      end
      tick();
      if (n % 1000 == 999) $display("[%s] random traffic: %0d operations", Name, n + 1);
    end
    read_all();
    check(corrected_count == corrected_before && uncorrectable_count == uncorrectable_before,
          "ECC event without an injected error");
    finish_test($sformatf("random traffic, %0d operations", count));
  endtask

  // Flip every stored bit position once
  task automatic test_single();
    int address;
    int corrected_before;
    int uncorrectable_before;
    scrub_enable = 1'b0;
    idle(4);
    for (int b = 0; b < StoredWidth; b++) begin
      address = b % Depth;
      corrected_before = corrected_count;
      uncorrectable_before = uncorrectable_count;
      flip(address, b);
      read_word(address);
      check(corrected_count == corrected_before + 1, $sformatf(
            "bit %0d of word %0d: %0d corrected events",
            b,
            address,
            corrected_count - corrected_before
            ));
      check(uncorrectable_count == uncorrectable_before, $sformatf(
            "bit %0d of word %0d flagged uncorrectable", b, address));
      check(event_address == address, $sformatf(
            "event address %0d, expected %0d", event_address, address));
      write_word(address, random_data());
    end
    finish_test($sformatf("single-bit errors corrected, %0d positions", StoredWidth));
  endtask

  // Two flips in one segment, then one flip in each of two segments
  task automatic test_double();
    int address;
    int first;
    int second;
    int corrected_before;
    int uncorrectable_before;
    scrub_enable = 1'b0;
    for (int s = 0; s < NumSegments; s++) begin
      for (int n = 0; n < 24; n++) begin
        address = $urandom_range(Depth - 1);
        first = $urandom_range(segment_size(s) - 1);
        second = (first + 1 + $urandom_range(segment_size(s) - 2)) % segment_size(s);
        corrected_before = corrected_count;
        uncorrectable_before = uncorrectable_count;
        flip(address, segment_bit(s, first));
        flip(address, segment_bit(s, second));
        read_pending = 1'b0;
        read_request = 1'b1;
        read_address = AddressWidth'(address);
        @(posedge clk_i);
        @(negedge clk_i);
        #1;
        check(read_valid, "no read_valid");
        read_request = 1'b0;
        check(uncorrectable_count == uncorrectable_before + 1, $sformatf(
              "segment %0d bits %0d and %0d not flagged", s, first, second));
        check(corrected_count == corrected_before, "double error reported as corrected");
        check(event_address == address, $sformatf(
              "event address %0d, expected %0d", event_address, address));
        write_word(address, random_data());
      end
    end
    if (NumSegments > 1) begin
      for (int n = 0; n < 24; n++) begin
        address = $urandom_range(Depth - 1);
        corrected_before = corrected_count;
        uncorrectable_before = uncorrectable_count;
        flip(address, segment_bit(0, $urandom_range(segment_size(0) - 1)));
        flip(address, segment_bit(NumSegments - 1, $urandom_range(segment_size(NumSegments - 1) - 1)
             ));
        read_word(address);
        check(corrected_count == corrected_before + 1, "two segment errors not corrected");
        check(uncorrectable_count == uncorrectable_before, "two segment errors flagged");
        write_word(address, random_data());
      end
    end
    finish_test("double-bit errors flagged uncorrectable");
  endtask

  // Let the scrubber find flipped words on its own
  task automatic test_scrub();
    stored_t clean[3];
    int address[3];
    int corrected_before;
    int uncorrectable_before;
    stored_t bad;
    scrub_enable = 1'b0;
    idle(4);
    corrected_before = corrected_count;
    uncorrectable_before = uncorrectable_count;
    for (int n = 0; n < 3; n++) begin
      address[n] = (n * 7 + 2) % Depth;
      clean[n]   = peek(address[n]);
      flip(address[n], $urandom_range(StoredWidth - 1));
    end
    flip(0, segment_bit(0, 0));
    flip(0, segment_bit(0, 1));
    bad = peek(0);
    scrub_enable = 1'b1;
    idle(6 * Depth + 8);
    scrub_enable = 1'b0;
    idle(4);
    for (int n = 0; n < 3; n++) begin
      check(peek(address[n]) == clean[n], $sformatf("word %0d not scrubbed", address[n]));
    end
    check(corrected_count == corrected_before + 3, $sformatf(
          "%0d corrected events, expected 3", corrected_count - corrected_before));
    check(uncorrectable_count >= uncorrectable_before + 2,
          "double error not flagged on every pass");
    check(peek(0) == bad, "scrubber wrote an uncorrectable word");
    write_word(0, random_data());
    finish_test("scrubber corrects flipped words and leaves bad ones");
  endtask

  // Scrub read of word 5 meets a functional write at a chosen point
  task automatic test_collision(input int offset, input string label);
    data_t old_data;
    data_t new_data;
    int wait_cycles;
    int uncorrectable_before;
    scrub_enable = 1'b0;
    idle(2);
    old_data = random_data();
    new_data = ~old_data;
    write_word(CollisionAddress, old_data);
    flip(CollisionAddress, $urandom_range(Width - 1));
    uncorrectable_before = uncorrectable_count;
    scrub_enable = 1'b1;

    // Wait until word 5 is the next scrub read
    wait_cycles = 0;
    while (!(gen_ram.u_ram.u_sweep.scrub_address == AddressWidth'(CollisionAddress) &&
             !gen_ram.u_ram.u_sweep.state_q.writeback) && wait_cycles < 8 * Depth) begin
      tick();
      wait_cycles++;
    end
    check(wait_cycles < 8 * Depth, "scrubber never reached word 5");

    if (offset == 0) begin
      issue_write(CollisionAddress, new_data);
      #1;
      if (TwoPort) check(gen_ram.u_ram.u_sweep.read_o, "no scrub read in the write cycle");
      tick();
    end else begin
      #1;
      check(gen_ram.u_ram.u_sweep.read_o, "scrub read of word 5 did not start");
      tick();
      if (offset == 2) begin
        #1;
        check(gen_ram.u_ram.u_sweep.capture, "corrected word 5 not captured");
        tick();
        check(gen_ram.u_ram.u_sweep.state_q.writeback, "no write-back pending");
      end
      issue_write(CollisionAddress, new_data);
      tick();
    end

    idle(6 * Depth);
    scrub_enable = 1'b0;
    idle(2);
    check(peek(CollisionAddress) [Width-1:0] == new_data, "word 5 lost the functional write");
    read_word(CollisionAddress);
    check(uncorrectable_count == uncorrectable_before, "uncorrectable event");
    finish_test({"scrub collision: write ", label});
  endtask

  // Functional traffic on another word defers the write-back
  task automatic test_deferred();
    stored_t clean;
    scrub_enable = 1'b0;
    idle(2);
    write_word(CollisionAddress, random_data());
    clean = peek(CollisionAddress);
    flip(CollisionAddress, $urandom_range(StoredWidth - 1));
    scrub_enable = 1'b1;
    while (!(gen_ram.u_ram.u_sweep.state_q.writeback &&
             gen_ram.u_ram.u_sweep.state_q.writeback_address == AddressWidth'(CollisionAddress))) begin
      tick();
    end
    for (int n = 0; n < 5; n++) begin
      issue_write((CollisionAddress + 1 + n) % Depth, random_data());
      tick();
      check(gen_ram.u_ram.u_sweep.state_q.writeback, "write-back lost under traffic");
    end
    idle(3);
    check(peek(CollisionAddress) == clean, "deferred write-back did not restore word 5");
    scrub_enable = 1'b0;
    finish_test("write-back deferred by traffic to another word");
  endtask

  // Reset during traffic, then use the RAM in its first cycle after the sweep
  task automatic test_reset();
    data_t first_data;
    scrub_enable = 1'b1;
    for (int n = 0; n < 50; n++) begin
      if ($urandom_range(1) == 1) issue_read($urandom_range(Depth - 1));
      else issue_write($urandom_range(Depth - 1), random_data());
      tick();
    end
    issue_read(1);
    @(posedge clk_i);
    #2;
    rst_n = 1'b0;
    #1;
    check(!read_valid && !init_done, "outputs not cleared by reset");
    @(negedge clk_i);
    read_pending  = 1'b0;
    read_request  = 1'b0;
    write_request = 1'b0;
    idle(2);
    for (int a = 0; a < Depth; a++) expected[a] = '0;
    rst_n = 1'b1;
    while (!init_done) tick();
    first_data = random_data();
    if (TwoPort) issue_read(3);
    issue_write(3, first_data);
    tick();
    read_word(3);
    read_all();
    finish_test("reset in mid-traffic, access in the first cycle after the sweep");
  endtask

  // A corrected functional read is written back, even while the word is read every cycle
  task automatic test_read_writeback();
    stored_t clean;
    int address;
    int corrected_before;
    scrub_enable = 1'b0;
    idle(4);
    for (int n = 0; n < 8; n++) begin
      address = $urandom_range(Depth - 1);
      clean = peek(address);
      flip(address, $urandom_range(StoredWidth - 1));
      corrected_before = corrected_count;
      if (TwoPort) begin
        for (int r = 0; r < 6; r++) read_word(address);
      end else begin
        read_word(address);
        idle(2);
        read_word(address);
      end
      check(peek(address) == clean, $sformatf("word %0d not written back", address));

      // Reads issued before the write-back lands see the error too, at most two of them
      check(corrected_count - corrected_before inside {[1 : 3]}, $sformatf(
            "%0d corrected events on word %0d, expected 1 to 3", corrected_count - corrected_before,
            address));
      corrected_before = corrected_count;
      read_word(address);
      read_word(address);
      check(corrected_count == corrected_before, $sformatf(
            "word %0d still corrected after its write-back", address));
    end
    finish_test("corrected functional reads written back");
  endtask

  // A functional write in the cycle of the corrected read result wins over the write-back
  task automatic test_read_writeback_cancel();
    int address;
    data_t new_data;
    scrub_enable = 1'b0;
    idle(4);
    for (int n = 0; n < 8; n++) begin
      address = $urandom_range(Depth - 1);
      new_data = random_data();
      flip(address, $urandom_range(Width - 1));
      read_word(address);
      if (n % 2 == 1 && TwoPort) issue_read(address);
      issue_write(address, new_data);
      tick();
      idle(3);
      check(peek(address)[Width-1:0] == new_data, $sformatf(
            "word %0d lost the functional write to a write-back", address));
      read_word(address);
    end
    finish_test("functional write cancels a queued write-back");
  endtask

  // One scrub read per step, one pass pulse per wrap, at the scrubbed address
  task automatic test_scrub_steps();
    int passes_before;
    int corrected_before;
    int start;
    int target;
    scrub_enable = 1'b0;
    idle(4);
    passes_before = pass_count;
    start = int'(gen_ram.u_ram.u_sweep.state_q.address);
    target = (start + 3) % Depth;
    flip(target, $urandom_range(StoredWidth - 1));
    corrected_before = corrected_count;
    for (int n = 0; n < 3 * Depth; n++) begin
      scrub_enable = 1'b1;
      tick();
      scrub_enable = 1'b0;
      idle(2 + n % 3);
      if (n == 3) begin
        check(corrected_count == corrected_before + 1, "scrub step did not correct its word");
        check(event_address == target, $sformatf(
              "scrub event address %0d, expected %0d", event_address, target));
      end
    end
    check(pass_count - passes_before == 3, $sformatf(
          "%0d scrub passes for %0d steps, expected 3", pass_count - passes_before, 3 * Depth));
    check(int'(gen_ram.u_ram.u_sweep.state_q.address) == start, "scrub address moved without a step");
    finish_test("one scrub read per step and one pass per wrap");
  endtask

  // Functional reads of the word under the scrub pointer take the pending steps
  task automatic test_scrub_read_steps(input bit with_error, input string label);
    int passes_before;
    int corrected_before;
    int uncorrectable_before;
    int start;
    int pointer;
    int target;
    stored_t clean;
    scrub_enable = 1'b0;
    idle(4);
    passes_before = pass_count;
    corrected_before = corrected_count;
    uncorrectable_before = uncorrectable_count;
    start = int'(gen_ram.u_ram.u_sweep.state_q.address);
    pointer = start;
    target = (start + Depth / 2) % Depth;
    clean = peek(target);
    if (with_error) flip(target, $urandom_range(StoredWidth - 1));

    // Read the pointer word in the step cycle, so that no scrub read can start
    for (int n = 0; n < 2 * Depth; n++) begin
      scrub_enable = 1'b1;
      issue_read(pointer);
      tick();
      scrub_enable = 1'b0;
      pointer = (pointer + 1) % Depth;

      // Read every cycle, or leave two idle cycles for a write-back and then reread the word
      for (int k = 0; k < 3; k++) begin
        if (with_error && k < 2) tick();
        else if (with_error) read_word((pointer + Depth - 1) % Depth);
        else read_word(k == 2 ? pointer : $urandom_range(Depth - 1));
      end
    end

    check(pass_count - passes_before == 2, $sformatf(
          "%0d scrub passes for %0d steps taken by reads, expected 2", pass_count - passes_before,
          2 * Depth));
    check(int'(gen_ram.u_ram.u_sweep.state_q.address) == start, "scrub pointer off after two passes");
    check(corrected_count - corrected_before == (with_error ? 1 : 0), $sformatf(
          "%0d corrected events, expected %0d", corrected_count - corrected_before,
          with_error ? 1 : 0));
    check(uncorrectable_count == uncorrectable_before, "uncorrectable event");
    check(peek(target) == clean, $sformatf("word %0d not written back", target));
    finish_test({"functional reads take the scrub steps, ", label});
  endtask

  // Wait until no write-back or read result is pending, then give the scrub pointer
  task automatic settle(output int pointer);
    scrub_enable = 1'b0;
    idle(4);
    pointer = int'(gen_ram.u_ram.u_sweep.state_q.address);
  endtask

  // A functional write to the pointer word meets the read that takes the step, in its cycle or
  // in the cycle of its result
  task automatic test_read_step_write(input int offset, input string label);
    int pointer;
    int next;
    int corrected_before;
    int uncorrectable_before;
    data_t new_data;
    for (int n = 0; n < 6; n++) begin
      settle(pointer);
      next = (pointer + 1) % Depth;
      new_data = random_data();
      flip(pointer, $urandom_range(StoredWidth - 1));
      uncorrectable_before = uncorrectable_count;

      // Read the pointer word in the step cycle
      scrub_enable = 1'b1;
      issue_read(pointer);
      if (offset == 0) issue_write(pointer, new_data);
      tick();
      scrub_enable = 1'b0;
      if (offset == 1) write_word(pointer, new_data);
      idle(4);
      check(int'(gen_ram.u_ram.u_sweep.state_q.address) == next, $sformatf(
            "pointer at %0d after the read of word %0d took the step, expected %0d",
            gen_ram.u_ram.u_sweep.state_q.address, pointer, next));
      check(peek(pointer)[Width-1:0] == new_data, $sformatf(
            "word %0d lost the functional write", pointer));

      // Reread the word, which must now be clean
      corrected_before = corrected_count;
      read_word(pointer);
      idle(2);
      check(corrected_count == corrected_before, $sformatf("word %0d still corrected", pointer));
      check(uncorrectable_count == uncorrectable_before, "uncorrectable event");
    end
    read_all();
    finish_test({"read that takes the step meets a write ", label});
  endtask

  // A write-back that waits or starts in the step cycle keeps the pointer read from taking the
  // step, and the step then goes to a scrub read of the same word
  task automatic test_read_step_writeback(input bit starts, input string label);
    int pointer;
    int other;
    int uncorrectable_before;
    stored_t clean_pointer;
    stored_t clean_other;
    for (int n = 0; n < 6; n++) begin
      settle(pointer);
      other = (pointer + 2 + $urandom_range(Depth - 4)) % Depth;
      clean_pointer = peek(pointer);
      clean_other = peek(other);
      flip(pointer, $urandom_range(StoredWidth - 1));
      flip(other, $urandom_range(StoredWidth - 1));
      uncorrectable_before = uncorrectable_count;

      // Find the error in the other word by a functional read, and let its write-back wait
      read_word(other);
      if (!starts) begin
        tick();
        check(gen_ram.u_ram.u_sweep.state_q.writeback, "no write-back of the corrected word");
      end

      // Read the pointer word in the step cycle
      scrub_enable = 1'b1;
      issue_read(pointer);
      tick();
      scrub_enable = 1'b0;
      check(!gen_ram.u_ram.u_sweep.state_q.read_step, $sformatf(
            "read of word %0d took the step beside a write-back", pointer));
      idle(Depth);
      check(int'(gen_ram.u_ram.u_sweep.state_q.address) == (pointer + 1) % Depth, $sformatf(
            "pointer at %0d, expected %0d after one step", gen_ram.u_ram.u_sweep.state_q.address,
            (pointer + 1) % Depth));
      check(peek(pointer) == clean_pointer, $sformatf("word %0d not scrubbed", pointer));
      check(peek(other) == clean_other, $sformatf("word %0d not written back", other));
      check(uncorrectable_count == uncorrectable_before, "uncorrectable event");
    end
    read_all();
    finish_test({"pointer read beside a write-back ", label});
  endtask

  // Steps in two cycles in a row, the second beside a read of the word that the first checked.
  // That read is not of the scrub position, so the second step must check the next word.
  task automatic test_read_checked_word(input bit read_first, input string label);
    int pointer;
    int next;
    int corrected_before;
    stored_t clean_next;
    for (int n = 0; n < 6; n++) begin
      settle(pointer);
      next = (pointer + 1) % Depth;
      clean_next = peek(next);
      flip(next, $urandom_range(StoredWidth - 1));
      corrected_before = corrected_count;

      // Check the pointer word by a scrub read or by a functional read, then read it again
      scrub_enable = 1'b1;
      if (read_first) issue_read(pointer);
      tick();
      issue_read(pointer);
      tick();
      scrub_enable = 1'b0;
      idle(8);
      check(int'(gen_ram.u_ram.u_sweep.state_q.address) == (pointer + 2) % Depth, $sformatf(
            "pointer at %0d after two steps from %0d, expected %0d",
            gen_ram.u_ram.u_sweep.state_q.address, pointer, (pointer + 2) % Depth));
      check(peek(next) == clean_next, $sformatf("word %0d skipped by the second step", next));
      check(corrected_count == corrected_before + 1 && event_address == next, $sformatf(
            "%0d corrected events at word %0d, expected one at word %0d",
            corrected_count - corrected_before, event_address, next));
    end
    read_all();
    finish_test({"second step beside a reread of the checked word ", label});
  endtask

  // A step that waits behind a read of another word is taken by the next read of the pointer
  // word, with no idle cycle of the read port before or after it
  task automatic test_waiting_step_read();
    int pointer;
    int other;
    for (int n = 0; n < 6; n++) begin
      settle(pointer);
      other = (pointer + 2 + $urandom_range(Depth - 4)) % Depth;

      // Step beside a read of another word, then read the pointer word
      scrub_enable = 1'b1;
      issue_read(other);
      tick();
      scrub_enable = 1'b0;
      issue_read(pointer);
      tick();
      for (int k = 0; k < 6; k++) read_word(other);
      check(int'(gen_ram.u_ram.u_sweep.state_q.address) == (pointer + 1) % Depth, $sformatf(
            "pointer at %0d with the read port busy, expected %0d after the read of word %0d",
            gen_ram.u_ram.u_sweep.state_q.address, (pointer + 1) % Depth, pointer));

      // Leave the port idle, which must not take a second step
      idle(4);
      check(int'(gen_ram.u_ram.u_sweep.state_q.address) == (pointer + 1) % Depth, $sformatf(
            "pointer at %0d after idle cycles, expected %0d", gen_ram.u_ram.u_sweep.state_q.address,
            (pointer + 1) % Depth));
    end
    finish_test("waiting step taken by a later read of the pointer word");
  endtask

  // Move the scrub pointer to a word with single steps
  task automatic move_pointer(input int target);
    int steps;
    scrub_enable = 1'b0;
    idle(4);
    steps = 0;
    while (int'(gen_ram.u_ram.u_sweep.state_q.address) != target && steps < 2 * Depth) begin
      scrub_enable = 1'b1;
      tick();
      scrub_enable = 1'b0;
      idle(2);
      steps++;
    end
    check(steps < 2 * Depth, $sformatf("scrub pointer never reached word %0d", target));
  endtask

  // A step in every cycle of an idle RAM reads a word in every cycle
  task automatic test_scrub_every_cycle();
    int start;
    int steps;
    int reads;
    int passes_before;
    settle(start);
    steps = Depth + 3;
    passes_before = pass_count;
    reads = 0;
    scrub_enable = 1'b1;
    for (int c = 0; c < steps; c++) begin
      #1;
      if (gen_ram.u_ram.u_sweep.read_o) reads++;
      tick();
    end
    scrub_enable = 1'b0;
    idle(4);
    check(reads == steps, $sformatf("%0d scrub reads for %0d steps in a row", reads, steps));
    check(int'(gen_ram.u_ram.u_sweep.state_q.address) == (start + steps) % Depth, $sformatf(
          "pointer at %0d after %0d steps from %0d", gen_ram.u_ram.u_sweep.state_q.address,
          steps, start));
    check(pass_count - passes_before == (start + steps) / Depth, $sformatf(
          "%0d passes, expected %0d", pass_count - passes_before, (start + steps) / Depth));
    finish_test("one scrub read per cycle at one step per cycle");
  endtask

  // Steps in five cycles in a row over words first and first + 1, with errors in either or both
  // and a functional write in a chosen cycle to one of them or to word first + 3. A negative
  // write cycle writes none.
  task automatic test_back_to_back(input int first, input bit first_error, input bit second_error,
                                   input int write_word_index, input int write_cycle,
                                   input string label);
    localparam int Steps = 5;
    int words[3];
    bit flipped[2];
    stored_t clean[2];
    data_t new_data;
    int passes_before;
    int corrected_before;
    int uncorrectable_before;
    int advanced;
    int expected_passes;
    int expected_corrected;
    bit held;
    bit expected_held;
    move_pointer(first);
    words[0] = first;
    words[1] = (first + 1) % Depth;
    words[2] = (first + 3) % Depth;
    flipped[0] = first_error;
    flipped[1] = second_error;
    new_data = random_data();
    for (int w = 0; w < 2; w++) begin
      clean[w] = peek(words[w]);
      if (flipped[w]) flip(words[w], $urandom_range(StoredWidth - 1));
    end
    passes_before = pass_count;
    corrected_before = corrected_count;
    uncorrectable_before = uncorrectable_count;
    held = 1'b0;

    // Step in every cycle, writing in the chosen one
    for (int c = 0; c < Steps; c++) begin
      scrub_enable = 1'b1;
      if (c == write_cycle) issue_write(words[write_word_index], new_data);
      #1;
      if (gen_ram.u_ram.u_sweep.scrub_hold) held = 1'b1;
      if (c != write_cycle && !gen_ram.u_ram.u_sweep.state_q.writeback &&
          !gen_ram.u_ram.u_sweep.state_q.read_valid) begin
        check(gen_ram.u_ram.u_sweep.read_o, $sformatf("no scrub read in idle cycle %0d", c));
      end
      tick();
    end
    scrub_enable = 1'b0;
    idle(4);

    // Check the words, the pointer and the pass count
    for (int w = 0; w < 2; w++) begin
      if (write_cycle >= 0 && w == write_word_index) begin
        check(peek(words[w])[Width-1:0] == new_data, $sformatf(
              "word %0d lost the functional write", words[w]));
      end else begin
        check(peek(words[w]) == clean[w], $sformatf("word %0d not scrubbed", words[w]));
      end
    end
    if (write_word_index == 2) begin
      check(peek(words[2])[Width-1:0] == new_data, $sformatf(
            "word %0d lost the functional write", words[2]));
    end
    advanced = (int'(gen_ram.u_ram.u_sweep.state_q.address) + Depth - first) % Depth;
    check(advanced >= 2 && advanced <= Steps, $sformatf(
          "pointer moved %0d words in %0d steps, expected 2 to %0d", advanced, Steps, Steps));
    expected_passes = (first + advanced >= Depth) ? 1 : 0;
    check(pass_count - passes_before == expected_passes, $sformatf(
          "%0d passes, expected %0d", pass_count - passes_before, expected_passes));
    // The second result meets the first word's write-back unless a write in cycle 0 or 1 stops
    // the first capture or delays the second read, or a write in cycle 2 reaches the second
    // word. The held word is read twice, and both reads report it.
    expected_held = first_error && second_error && !(write_cycle inside {0, 1}) &&
        !(write_word_index == 1 && write_cycle == 2);
    check(held == expected_held, $sformatf("pointer hold %0b, expected %0b", held, expected_held));
    if (write_cycle < 0 || write_word_index == 2) begin
      expected_corrected = int'(first_error) + int'(second_error) + int'(expected_held);
      check(corrected_count - corrected_before == expected_corrected, $sformatf(
            "%0d corrected events, expected %0d", corrected_count - corrected_before,
            expected_corrected));
    end
    check(uncorrectable_count == uncorrectable_before, "uncorrectable event");

    // Reread both words, which must now be clean
    corrected_before = corrected_count;
    for (int w = 0; w < 3; w++) read_word(words[w]);
    idle(2);
    check(corrected_count == corrected_before, "word still corrected after the scrub");
    finish_test({"steps in a row, ", label});
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    errors = 0;
    corrected_count = 0;
    uncorrectable_count = 0;
    pass_count = 0;
    mismatch_count = 0;
    event_address = -1;
    rst_n = 1'b0;
    read_request = 1'b0;
    write_request = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    scrub_enable = 1'b0;
    read_pending = 1'b0;
    void'($urandom(Seed));
    @(negedge clk_i);
    $display("[%s] %0d x %0d bits, segments of %0d, %0d check bits each, %s", Name, Depth, Width,
             SegmentBits, CheckWidth, TwoPort ? "1r1w" : "1p");
    check($bits(peek(0)) == StoredWidth, "stored word width");
    test_init();
    test_random(Operations);
    test_single();
    test_double();
    test_scrub();
    test_collision(1, "in the cycle after the scrub read");
    test_collision(0, "in the cycle of the scrub read");
    test_collision(2, "in the write-back cycle");
    test_deferred();
    test_read_writeback();
    test_read_writeback_cancel();
    test_scrub_steps();
    test_scrub_read_steps(1'b0, "reads in every cycle");
    test_scrub_read_steps(1'b1, "with a corrected word");
    if (TwoPort) test_read_step_write(0, "in its cycle");
    test_read_step_write(1, "in the cycle of its result");
    test_read_step_writeback(1'b0, "that waits");
    test_read_step_writeback(1'b1, "that starts in the step cycle");
    test_read_checked_word(1'b0, "after a scrub read");
    test_read_checked_word(1'b1, "after a functional read");
    test_waiting_step_read();
    test_scrub_every_cycle();
    test_back_to_back(2, 1'b1, 1'b0, 0, -1, "error in the first word");
    test_back_to_back(2, 1'b0, 1'b1, 0, -1, "error in the second word");
    test_back_to_back(2, 1'b1, 1'b1, 0, -1, "errors in both words");
    test_back_to_back(Depth - 1, 1'b1, 1'b1, 0, -1, "errors in both words across the pass end");
    test_back_to_back(Depth - 2, 1'b1, 1'b1, 0, -1, "errors in both words up to the pass end");
    test_back_to_back(2, 1'b1, 1'b1, 2, 2, "write-back held up by a write to another word");
    test_back_to_back(Depth - 1, 1'b1, 1'b1, 2, 2, "held word after the pass end");
    test_back_to_back(Depth - 2, 1'b1, 1'b1, 2, 2, "held word at the pass end");
    for (int c = 0; c < 3; c++) begin
      test_back_to_back(2, 1'b1, 1'b1, 0, c, $sformatf("write to the first word in cycle %0d", c));
      test_back_to_back(2, 1'b1, 1'b1, 1, c + 1, $sformatf(
                        "write to the second word in cycle %0d", c + 1));
    end
    check(mismatch_count == 0, $sformatf("%0d mismatch cycles without an upset", mismatch_count));
    finish_test("no sweep state mismatch without an upset");
    test_reset();
    test_random(Operations / 4);
    done_o = 1'b1;
  end

endmodule

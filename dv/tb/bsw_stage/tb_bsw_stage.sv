module tb_bsw_stage;
  import gv_tb_pkg::*;

  localparam int unsigned Depth = 1024;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned SkidBytes = 2;
  // cycles from a commit to its first byte at the output, with the output free
  localparam int unsigned FirstByteCycles = 3;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int errors = 0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  logic in_valid = 1'b0;
  logic in_ready;
  logic [7:0] in_byte = '0;
  logic discard = 1'b0;
  logic commit = 1'b0;
  logic rollback = 1'b0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [7:0] out_byte;
  logic empty;

  gv_bsw_stage #(
      .Depth(Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_byte  (in_byte),
      .discard  (discard),
      .commit   (commit),
      .rollback (rollback),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_byte (out_byte),
      .empty    (empty)
  );

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // reference: bytes since the mark, and committed bytes not yet out
  byte unsigned tentative[$];
  byte unsigned committed[$];
  int unsigned mark_pos = 0;
  int unsigned waiting = 0;
  int unsigned out_count = 0;
  longint unsigned last_out_cycle = 0;
  bit last_was_word_end = 1'b0;

  // cases reached
  int unsigned commit_on_word_write = 0;
  int unsigned commit_after_word_write = 0;
  int unsigned rollback_on_word_write = 0;
  int unsigned rollback_after_word_write = 0;
  int unsigned rollback_into_word = 0;
  int unsigned full_cycles = 0;
  int unsigned empty_on_boundary = 0;

  function automatic int unsigned tail_pos();
    return mark_pos + tentative.size();
  endfunction

  function automatic int unsigned held();
    return tentative.size() + committed.size();
  endfunction

  always @(posedge clk) begin
    bit write;
    bit word_end;
    byte unsigned expected;
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog");
      end_run(errors);
    end

    if (!rst_n) begin
      if (out_valid) fail("output valid in reset");
      tentative.delete();
      committed.delete();
      mark_pos = 0;
      waiting = 0;
      last_was_word_end = 1'b0;
    end else begin
      // ports against the reference, before this edge's transfers
      if (empty !== (held() == 0)) fail($sformatf("empty %b with %0d bytes held", empty, held()));
      if (!discard) begin
        if (in_ready && held() > Depth + SkidBytes - 1)
          fail($sformatf("ready with %0d bytes held", held()));
        if (!in_ready && (held() < Depth || held() > Depth + SkidBytes))
          fail($sformatf("not ready with %0d bytes held", held()));
      end
      if (!in_ready && !discard) full_cycles++;

      if (committed.size() != 0 && !out_valid) begin
        waiting++;
        if (waiting >= FirstByteCycles) fail($sformatf("no output %0d cycles", waiting));
      end else begin
        waiting = 0;
      end

      if (out_valid && out_ready) begin
        if (committed.size() == 0) begin
          fail($sformatf("byte %02x out beyond the mark", out_byte));
        end else begin
          expected = committed.pop_front();
          if (out_byte !== expected)
            fail($sformatf("byte %0d is %02x, expected %02x", out_count, out_byte, expected));
          out_count++;
          last_out_cycle = cycle;
          if (held() == 0 && mark_pos % WordBytes == 0) empty_on_boundary++;
        end
      end

      write = in_valid && in_ready && !discard;
      word_end = write && (tail_pos() % WordBytes == WordBytes - 1);
      if (commit && word_end) commit_on_word_write++;
      if (commit && last_was_word_end) commit_after_word_write++;
      if (rollback && word_end) rollback_on_word_write++;
      if (rollback && last_was_word_end) rollback_after_word_write++;
      if (rollback && (mark_pos % WordBytes != 0) && (tail_pos() / WordBytes > mark_pos / WordBytes))
        rollback_into_word++;

      // commit takes the bytes before this cycle's write, and rollback drops the write
      if (commit) begin
        mark_pos += tentative.size();
        while (tentative.size() != 0) committed.push_back(tentative.pop_front());
      end
      if (rollback) begin
        tentative.delete();
      end else if (write) begin
        tentative.push_back(in_byte);
      end
      last_was_word_end = word_end && !rollback;
    end
  end

  // stimulus, driven on the falling edge
  int unsigned out_ready_percent = 100;

  task automatic cycle_with(input bit offer, input bit do_commit, input bit do_rollback,
                            input bit drop = 1'b0);
    in_valid = offer;
    in_byte = 8'($urandom);
    discard = drop;
    commit = do_commit;
    rollback = do_rollback;
    out_ready = chance(out_ready_percent);
    @(negedge clk);
    in_valid = 1'b0;
    discard  = 1'b0;
    commit   = 1'b0;
    rollback = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) cycle_with(1'b0, 1'b0, 1'b0);
  endtask

  // offer bytes until the reference holds count more
  task automatic put(input int unsigned count);
    int unsigned target = tail_pos() + count;
    while (tail_pos() < target) cycle_with(1'b1, 1'b0, 1'b0);
  endtask

  // offer bytes until the tail sits on the given lane
  task automatic put_to_lane(input int unsigned lane);
    while (tail_pos() % WordBytes != lane) cycle_with(1'b1, 1'b0, 1'b0);
  endtask

  task automatic drain();
    int unsigned saved = out_ready_percent;
    out_ready_percent = 100;
    while (committed.size() != 0) cycle_with(1'b0, 1'b0, 1'b0);
    idle(2);
    if (empty != (tentative.size() == 0)) fail("empty flag wrong after the drain");
    out_ready_percent = saved;
  endtask

  // the last byte of a word together with a commit or a rollback, then the
  // same in the cycle after it, in which the word is written
  task automatic word_write_case(input bit use_commit);
    put_to_lane(WordBytes - 1);
    while (!in_ready) cycle_with(1'b0, 1'b0, 1'b0);
    cycle_with(1'b1, use_commit, !use_commit);
    put_to_lane(WordBytes - 1);
    while (!in_ready) cycle_with(1'b0, 1'b0, 1'b0);
    cycle_with(1'b1, 1'b0, 1'b0);
    cycle_with(1'b1, use_commit, !use_commit);
    put(pick(1, 20));
    cycle_with(1'b0, 1'b1, 1'b0);
  endtask

  task automatic rollback_cases();
    // mark inside a word, tail two words on, so the mark word is already in the array
    put(13);
    cycle_with(1'b0, 1'b1, 1'b0);
    put(7);
    cycle_with(1'b0, 1'b0, 1'b1);
    put(10);
    cycle_with(1'b0, 1'b1, 1'b0);

    // mark and tail in one word
    put(3);
    cycle_with(1'b0, 1'b1, 1'b0);
    put(2);
    cycle_with(1'b0, 1'b0, 1'b1);
    put(4);
    cycle_with(1'b0, 1'b1, 1'b0);

    // several rollbacks to one mark, each tail further on
    put_to_lane(5);
    cycle_with(1'b0, 1'b1, 1'b0);
    for (int i = 1; i <= 5; i++) begin
      put(i * 9);
      cycle_with(1'b1, 1'b0, 1'b1);
    end
    put(6);
    cycle_with(1'b0, 1'b1, 1'b0);

    // mark on a word boundary
    put_to_lane(0);
    cycle_with(1'b0, 1'b1, 1'b0);
    put(17);
    cycle_with(1'b0, 1'b0, 1'b1);
    put(1);
    cycle_with(1'b0, 1'b1, 1'b0);
  endtask

  // fill the buffer with nothing committed, so it is full at exactly Depth bytes
  task automatic full_case(input int unsigned out_first);
    out_ready_percent = 100;
    put(out_first);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
    put_to_lane(3);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();

    out_ready_percent = 0;
    while (in_ready) cycle_with(1'b1, 1'b0, 1'b0);
    if (held() != Depth) fail($sformatf("full at %0d bytes", held()));
    repeat (6) cycle_with(1'b1, 1'b0, 1'b0);
    if (held() != Depth) fail($sformatf("took bytes when full, %0d held", held()));

    // a rollback when full frees the whole buffer
    cycle_with(1'b0, 1'b0, 1'b1);
    while (in_ready) cycle_with(1'b1, 1'b0, 1'b0);
    if (held() != Depth) fail($sformatf("full at %0d bytes after the rollback", held()));

    // a commit when full lets the skid buffer take two bytes, then two more come in
    cycle_with(1'b1, 1'b1, 1'b0);
    repeat (8) cycle_with(1'b1, 1'b0, 1'b0);
    if (held() != Depth + SkidBytes) fail($sformatf("%0d bytes held, full after a commit", held()));
    cycle_with(1'b0, 1'b0, 1'b1);

    // a mark inside a word, full again, then back to the mark
    out_ready_percent = 100;
    repeat (21) cycle_with(1'b0, 1'b0, 1'b0);
    out_ready_percent = 0;
    put(5);
    cycle_with(1'b0, 1'b1, 1'b0);
    while (in_ready) cycle_with(1'b1, 1'b0, 1'b0);
    cycle_with(1'b1, 1'b0, 1'b1);
    put(11);
    cycle_with(1'b0, 1'b1, 1'b0);
    out_ready_percent = 60;
    drain();
  endtask

  // the output empties the buffer on a word boundary, once when the mark
  // follows the word write by one cycle and once with the tail on the mark
  task automatic boundary_case();
    out_ready_percent = 100;
    put_to_lane(0);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
    put(16);
    cycle_with(1'b1, 1'b1, 1'b0);
    put(7);
    drain();
    cycle_with(1'b0, 1'b0, 1'b1);
    put(1);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
    put(8);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
    put(3);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
  endtask

  // with the output always ready, bytes leave on two cycles of every three
  task automatic rate_case(input int unsigned count);
    longint unsigned first_out_cycle;
    out_ready_percent = 100;
    drain();
    put(count);
    cycle_with(1'b0, 1'b1, 1'b0);
    while (!out_valid) cycle_with(1'b0, 1'b0, 1'b0);
    first_out_cycle = cycle + 1;
    drain();
    if (last_out_cycle - first_out_cycle != longint'(3 * count / 2 - 2))
      fail($sformatf("%0d bytes out over %0d cycles", count, last_out_cycle - first_out_cycle + 1));
  endtask

  // random traffic with discards, backpressure and stretches without output
  task automatic random_traffic(input int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      int unsigned action = pick(0, 99);
      if (i % 3000 == 0) out_ready_percent = chance(20) ? 0 : pick(30, 100);
      cycle_with(chance(70), action < 6, action >= 6 && action < 9, chance(3));
    end
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();
  endtask

  task automatic reset_for(input int unsigned cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  initial begin : main
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_bsw_stage seed %0d", seed);

    @(negedge clk);
    reset_for(4);

    // a byte and a commit in the first cycle after reset
    cycle_with(1'b1, 1'b0, 1'b0);
    cycle_with(1'b0, 1'b1, 1'b0);
    drain();

    for (int pass = 0; pass < 3; pass++) begin
      out_ready_percent = (pass == 0) ? 100 : (pass == 1) ? 0 : 50;
      rollback_cases();
      word_write_case(1'b1);
      word_write_case(1'b0);
      drain();
    end

    full_case(0);
    full_case(13);
    full_case(1021);
    boundary_case();
    rate_case(300);

    random_traffic(40_000);

    // reset in mid-traffic, then bytes in the first cycle after it
    out_ready_percent = 50;
    repeat (200) cycle_with(chance(80), chance(5), 1'b0);
    reset_for(3);
    put(9);
    cycle_with(1'b0, 1'b1, 1'b0);
    random_traffic(10_000);

    $display("commit on a word write %0d, after one %0d, rollback on one %0d, after one %0d",
             commit_on_word_write, commit_after_word_write, rollback_on_word_write,
             rollback_after_word_write);
    $display("rollbacks into a written word %0d, full cycles %0d, empty on a word boundary %0d",
             rollback_into_word, full_cycles, empty_on_boundary);
    $display("%0d bytes out", out_count);
    if (commit_on_word_write == 0 || commit_after_word_write == 0) fail("commit case not reached");
    if (rollback_on_word_write == 0 || rollback_after_word_write == 0)
      fail("rollback case not reached");
    if (rollback_into_word == 0) fail("rollback into a written word not reached");
    if (full_cycles == 0) fail("full buffer not reached");
    if (empty_on_boundary == 0) fail("empty on a word boundary not reached");
    end_run(errors);
  end

endmodule

// Read-data FIFO and array tests, included in the line-data buffer testbench

// Upsets in the read-data FIFO: one bit corrected, two bits reported on m_dat
task automatic test_fifo_upset(bit double, string name);
  start_test();
  for (int round = 0; round < 10; round++) begin
    int slot;
    int bit0 = $urandom_range(`CHX_DCODE_W - 1);
    int word = bit0 / 72;
    int bit1 = word * 72 + (bit0 % 72 + 1 + $urandom_range(70)) % 72;
    md_read_t read;
    while (!plan.push_fits()) step();
    slot = plan.plan_push(plan.random_beat());
    repeat (3) step();
    u_dut.fifo_mem_reg[slot][bit0] ^= 1'b1;
    if (double) u_dut.fifo_mem_reg[slot][bit1] ^= 1'b1;
    plan.slot_damaged[slot] = 1'b1;
    plan.slot_damage[slot].ce = !double;
    plan.slot_damage[slot].ue = double;
    plan.slot_damage[slot].mismatch = 1'b0;
    while (!plan.md_fits(slot)) step();
    read = plan.plan_md(slot);
    plan.expect_event(plan.now + 1, double, 1'b0, 1, read.addr, read.beat, word,
                      double ? code_syndrome(bit0) ^ code_syndrome(bit1) : code_syndrome(bit0));
    step();
  end
  settle();
  finish_test(name);
endtask

// The pointer copy forced to another slot: cause 5 in the same cycle, and it stays while the
// two differ. Beats pushed before and after still read clean from the pointer's own slots.
task automatic test_fifo_ptr_force();
  int slot;
  md_read_t read;
  start_test();
  for (int push = 0; push < 11; push++) begin
    while (!plan.push_fits()) step();
    slot = plan.plan_push(plan.random_beat());
    step();
    while (!plan.md_fits(slot)) step();
    read = plan.plan_md(slot);
    step();
  end
  force u_dut.fifo_push_ptr_copy_reg = u_dut.fifo_push_ptr_reg ^ 5'b00100;
  plan.fatal_addr_from  = plan.now + 1;
  plan.fatal_addr_until = -1;
  step();
  release u_dut.fifo_push_ptr_copy_reg;
  for (int push = 0; push < 3; push++) begin
    while (!plan.push_fits()) step();
    slot = plan.plan_push(plan.random_beat());
    step();
    while (!plan.md_fits(slot)) step();
    read = plan.plan_md(slot);
    step();
  end
  settle();
  finish_test("data_buf_fifo_ptr_force");
endtask

// A write from the last lap lost at the FIFO: the slot still holds the beat one lap behind, so
// its CompData read is a mismatch.
task automatic test_fifo_lost_push();
  int slot;
  md_read_t read;
  start_test();
  for (int push = 0; push < 2 * DB_SLOTS + 2; push++) begin
    while (!plan.push_fits()) step();
    slot = plan.plan_push(plan.random_beat());
    if (push == 2 * DB_SLOTS - 1) begin
      step();
      force u_dut.r_in_reg = 1'b0;
      step();
      release u_dut.r_in_reg;
      plan.slot_damaged[slot] = 1'b1;
      plan.slot_damage[slot].ce = 1'b0;
      plan.slot_damage[slot].ue = 1'b0;
      plan.slot_damage[slot].mismatch = 1'b1;
    end else begin
      step();
    end
    while (!plan.md_fits(slot)) step();
    read = plan.plan_md(slot);
    if (read.mismatch) begin
      plan.expect_md_event(plan.now + 1, read, 1'b1, 1'b1, 4);
      plan.fatal_addr_at[plan.now+1] = 1'b1;
    end
    step();
  end
  settle();
  finish_test("data_buf_fifo_lost_push");
endtask

// Lost writes in the first lap after reset: each slot still holds its poison word, so its
// CompData read is uncorrectable in all four words, with syndrome 0x05 against lap 00, and the
// slice carries on.
task automatic test_fifo_poison();
  start_test();
  for (int push = 0; push < DB_SLOTS; push++) begin
    int slot;
    md_read_t read;
    while (!plan.push_fits()) step();
    slot = plan.plan_push(plan.random_beat());
    step();
    force u_dut.r_in_reg = 1'b0;
    step();
    release u_dut.r_in_reg;
    plan.slot_damaged[slot] = 1'b1;
    plan.slot_damage[slot].ce = 1'b0;
    plan.slot_damage[slot].ue = 1'b1;
    plan.slot_damage[slot].mismatch = 1'b0;
    while (!plan.md_fits(slot)) step();
    read = plan.plan_md(slot);
    plan.expect_event(plan.now + 1, 1'b1, 1'b0, 1, read.addr, read.beat, 0, 8'h05);
    plan.events[$].due_count = 4;
    step();
  end
  settle();
  finish_test("data_buf_fifo_poison");
endtask

// Array test of the spare line: the expected log entry comes from the flipped bits alone.
task automatic array_test(int bit0, int bit1, bit double, bit beat);
  int word0 = bit0 / 72;
  int word1 = bit1 / 72;
  bit flip0 = bit0 < `CHX_DCODE_W;
  bit flip1 = double && bit1 < `CHX_DCODE_W && bit1 != bit0;
  test_event.cycle = -1;
  test_event.port = 3;
  test_event.addr = '0;
  test_event.beat = beat;
  test_event.dce = 1'b0;
  test_event.due = 1'b0;
  test_event.dce_count = 0;
  test_event.due_count = 0;
  test_event_pending = flip0 || flip1;
  if (flip0 && flip1 && word0 == word1) begin
    test_event.due = 1'b1;
    test_event.due_mismatch = 1'b0;
    test_event.due_word = word0;
    test_event.due_syndrome = code_syndrome(bit0) ^ code_syndrome(bit1);
    test_event.due_count = 1;
  end else begin
    int first = !flip0 ? bit1 : !flip1 ? bit0 : (word1 < word0 ? bit1 : bit0);
    test_event.dce = 1'b1;
    test_event.dce_word = first / 72;
    test_event.dce_syndrome = code_syndrome(first);
    test_event.dce_count = (flip0 && flip1) ? 2 : 1;
  end
  test_bit0   = 9'(bit0);
  test_bit1   = 9'(bit1);
  test_double = double;
  test_beat   = beat;
  test_start  = 1'b1;
  step();
  test_start = 1'b0;
  if (!test_busy) error("array test not busy after its start");
  while (test_busy) begin
    plan.random_cycle(50, 50, 40, 40);
    step();
  end
  if (test_event_pending) error("array test ended without its check");
endtask

// The array test read with a row-address fault on all six macros of the bank, in an idle
// buffer where the write and the read take the first two cycles: every word of the spare line
// comes from another row, whose indices differ. That row holds its poison word, which against
// the spare line's fold reads as a corrected word with the code's present table, so the
// mismatch must come from the index check.
task automatic array_test_row_fault(bit beat);
  test_event.cycle = -1;
  test_event.port = 3;
  test_event.addr = '0;
  test_event.beat = beat;
  test_event.dce = 1'b0;
  test_event.dce_count = 0;
  test_event.due = 1'b1;
  test_event.due_mismatch = 1'b1;
  test_event.due_word = 0;
  test_event.due_syndrome = -1;
  test_event.due_count = 4;
  test_event_pending = 1'b1;
  test_bit0 = 9'd511;
  test_double = 1'b0;
  test_beat = beat;
  test_start = 1'b1;
  step();
  test_start = 1'b0;
  repeat (2) step();
  force_row_fault(beat, -1, 7'h02);
  step();
  release_row_fault();
  while (test_busy) step();
  if (test_event_pending) error("array test ended without its check");
endtask

task automatic test_array();
  start_test();
  for (int round = 0; round < 24; round++) begin
    int bit0 = $urandom_range(`CHX_DCODE_W - 1);
    int bit1 = round % 3 == 0 ? (bit0 / 72) * 72 + (bit0 % 72 + 1 + $urandom_range(
        70
    )) % 72 : $urandom_range(
        `CHX_DCODE_W - 1
    );
    array_test(bit0, bit1, round % 2 == 1 || round % 3 == 0, $urandom_range(1));
    run_random(20, 60, 50, 40, 40);
  end
  array_test(300, 400, 1'b1, 1'b0);
  drain();
  settle();
  array_test_row_fault(1'b0);
  array_test_row_fault(1'b1);
  finish_test("data_buf_array_test");
endtask

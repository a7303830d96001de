// Tests of the line-data buffer testbench, included in the testbench module

task automatic run_random(int cycles, int write_pct, int read_pct, int push_pct, int md_pct);
  repeat (cycles) begin
    plan.random_cycle(write_pct, read_pct, push_pct, md_pct);
    step();
  end
endtask

// no new lines or R beats, so that the planned reads drain
task automatic drain();
  repeat (400) begin
    plan.random_cycle(60, 70, 0, 80, 1'b0);
    step();
  end
endtask

task automatic test_random_traffic();
  int merges;
  start_test();
  merges = plan.merges_done;
  run_random(3000, 70, 50, 40, 40);
  run_random(1000, 95, 90, 90, 90);
  drain();
  if (plan.merges_done == merges) error("no merge in random traffic");
  finish_test("data_buf_random_traffic");
endtask

// Both arrival orders on one line, partial words in each, then reads at the minimum gap
task automatic test_merge_orders();
  start_test();
  for (int round = 0; round < 8; round++) begin
    int line = round;
    mask_t mask0 = {$urandom} & 32'h0f0f_00ff;
    mask_t mask1 = {$urandom} | 32'h0000_0010;
    plan.allocate(line, use_of(
                  line_use::REQ_FIRST, line_use::SNP_FIRST, mask0 | 32'h1, mask1 & ~32'h0100_0000));
    for (int beat = 0; beat < 2; beat++) begin
      while (plan.lines[line].takes[beat].size() != 0) begin
        while (!plan.write_fits(line, beat)) step();
        void'(plan.plan_write(line, beat, plan.random_beat()));
        step();
      end
      read_beat(line, beat);
    end
  end
  settle();
  finish_test("data_buf_merge_orders");
endtask

// Upsets in a stored word, read by a W command: one bit is corrected at the port, two bits
// are fatal there
task automatic test_w_upset(bit double, string name);
  start_test();
  for (int round = 0; round < 6; round++) begin
    int line = 2 + round;
    int beat = $urandom_range(1);
    int bit0 = $urandom_range(`CHX_DCODE_W - 1);
    int word = bit0 / 72;
    int bit1 = word * 72 + (bit0 % 72 + 1 + $urandom_range(70)) % 72;
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    write_line(line);
    flip_buffer_bit(line, beat, bit0);
    if (double) flip_buffer_bit(line, beat, bit1);
    plan.lines[line].damaged[beat] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      plan.lines[line].damage[beat][w] = w != word ? WORD_CLEAN : double ? WORD_UE : WORD_CE;
      plan.lines[line].damage_syndrome[beat][w] = double ?
          code_syndrome(bit0) ^ code_syndrome(bit1) : code_syndrome(bit0);
    end
    read_beat(line, beat);
    read_beat(line, 1 - beat);
  end
  settle();
  finish_test(name);
endtask

// A merge meets an upset word: corrected and logged with one bit, never written with two, and
// with a wrong generation folded into the first write it is a mismatch.
typedef enum int {
  MERGE_CE,
  MERGE_UE,
  MERGE_GEN
} merge_fault_e;

task automatic test_merge_fault(merge_fault_e fault, string name);
  start_test();
  for (int round = 0; round < 4; round++) begin
    int line = 12 + round;
    int bit0 = $urandom_range(63);
    int bit1 = (bit0 + 1 + $urandom_range(70)) % 72;
    write_cmd_t cmd;
    longint compare;
    int syndrome;

    // beat 0: word 0 is half written first, then merged
    plan.allocate(line, use_of(line_use::REQ_FIRST, line_use::FULL, 32'h0000_000f, '0));
    while (!plan.write_fits(line, 0)) step();
    cmd = plan.plan_write(line, 0, plan.random_beat());
    compare = plan.now + DB_CMD_LAT;
    while (plan.now < compare + 3) step();
    if (fault == MERGE_GEN) force u_dut.wr_fold_gen_reg = cmd.gen ^ 2'b01;
    step();
    if (fault == MERGE_GEN) release u_dut.wr_fold_gen_reg;
    step();

    if (fault != MERGE_GEN) flip_buffer_bit(line, 0, bit0);
    if (fault == MERGE_UE) flip_buffer_bit(line, 0, bit1);
    syndrome = fault == MERGE_UE ? code_syndrome(bit0) ^ code_syndrome(bit1) :
        fault == MERGE_CE ? code_syndrome(bit0) : -1;

    while (!plan.write_fits(line, 0)) step();
    cmd = plan.plan_write(line, 0, plan.random_beat());
    compare = plan.now + DB_CMD_LAT;
    if (cmd.merge != 4'b0001) error($sformatf("merge bits %b", cmd.merge));
    plan.expect_event(compare + 3, fault != MERGE_CE, fault == MERGE_GEN, 2, cmd.addr, 1'b0, 0,
                      syndrome);
    if (fault == MERGE_UE) plan.fatal_ue_at[compare+3] = 1'b1;
    if (fault == MERGE_GEN) plan.fatal_addr_at[compare+3] = 1'b1;

    // the bad word keeps its stored bits
    if (fault != MERGE_CE) begin
      plan.lines[line].damaged[0] = 1'b1;
      for (int w = 0; w < 4; w++) begin
        plan.lines[line].damage[0][w] = w != 0 ? WORD_CLEAN :
            fault == MERGE_UE ? WORD_UE : WORD_MISMATCH;
        plan.lines[line].damage_syndrome[0][w] = syndrome;
      end
    end
    step();
    write_line(line);
    read_beat(line, 0);
    read_beat(line, 1);
  end
  settle();
  finish_test(name);
endtask

// A wrong generation folded into a whole-beat write. One generation bit wrong is a mismatch, both
// wrong are two folded bits and uncorrectable.
task automatic test_gen_force();
  start_test();
  for (int round = 0; round < 6; round++) begin
    int line = 20 + round % 2;
    int beat = (round / 2) % 2;
    gen_t flip = round < 2 ? 2'b01 : round < 4 ? 2'b10 : 2'b11;
    write_cmd_t cmd;
    longint compare;
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    while (!plan.write_fits(line, beat)) step();
    cmd = plan.plan_write(line, beat, plan.random_beat());
    compare = plan.now + DB_CMD_LAT;
    while (plan.now < compare + 3) step();
    force u_dut.wr_fold_gen_reg = cmd.gen ^ flip;
    step();
    release u_dut.wr_fold_gen_reg;
    write_line(line);
    plan.lines[line].damaged[beat] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      plan.lines[line].damage[beat][w] = flip == 2'b11 ? WORD_UE : WORD_MISMATCH;
      plan.lines[line].damage_syndrome[beat][w] = -1;
    end
    read_beat(line, beat);
    read_beat(line, 1 - beat);
  end
  settle();
  finish_test("data_buf_gen_force");
endtask

// A row-address fault on every macro of a bank reads the neighbouring line, whose fold differs
// in one line bit.
task automatic test_row_fault();
  start_test();
  for (int round = 0; round < 4; round++) begin
    int line = 2 * round;
    int other = line ^ 1;
    int beat = round % 2;
    longint read_cycle;
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    plan.allocate(other, use_of(line_use::FULL, line_use::FULL, '0, '0));
    write_line(line);
    write_line(other);
    plan.lines[line].damaged[beat] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      plan.lines[line].damage[beat][w] = WORD_MISMATCH;
      plan.lines[line].damage_syndrome[beat][w] = -1;
    end
    while (!plan.read_fits(line, beat)) step();
    void'(plan.plan_read(line, beat));
    read_cycle = plan.now + 1;
    step();
    force_row_fault(beat, -1, 7'h01);
    step();
    release_row_fault();
    read_beat(line, 1 - beat);
    read_beat(other, 0);
    read_beat(other, 1);
  end
  settle();
  finish_test("data_buf_row_fault");
endtask

// The write row address forced to the neighbouring line: the neighbour reads back a word whose
// fold names another line, and the line itself still holds its previous use.
task automatic test_write_row_force();
  start_test();
  for (int round = 0; round < 2; round++) begin
    int line = 8 + 4 * round;
    int other = line + 1;
    int beat = round;
    write_cmd_t cmd;
    longint compare;
    // Generations 11 for the line's earlier use, then 10 for the line and its neighbour, so
    // that each difference below is one folded bit (generation bit 0 or line bit 0).
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    write_line(line);
    read_beat(line, 0);
    read_beat(line, 1);
    repeat (3) plan.allocate(other, use_of(line_use::FULL, line_use::FULL, '0, '0));
    write_line(other);

    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    while (!plan.write_fits(line, beat)) step();
    cmd = plan.plan_write(line, beat, plan.random_beat());
    compare = plan.now + DB_CMD_LAT;
    while (plan.now < compare + 3) step();
    // The row pair disagrees until the next write loads both registers again.
    force u_dut.wr_line_reg = 7'(other);
    plan.fatal_addr_from  = plan.now + 1;
    plan.fatal_addr_until = -1;
    step();
    release u_dut.wr_line_reg;
    cmd = plan.plan_write(line, 1 - beat, plan.random_beat());
    plan.fatal_addr_until = plan.now + DB_CMD_LAT + 3;
    step();
    write_line(line);
    for (int w = 0; w < 4; w++) begin
      plan.lines[line].damage[beat][w] = WORD_MISMATCH;
      plan.lines[line].damage_syndrome[beat][w] = -1;
      plan.lines[other].damage[beat][w] = WORD_MISMATCH;
      plan.lines[other].damage_syndrome[beat][w] = -1;
    end
    plan.lines[line].damaged[beat]  = 1'b1;
    plan.lines[other].damaged[beat] = 1'b1;
    read_beat(line, 0);
    read_beat(line, 1);
    read_beat(other, 0);
    read_beat(other, 1);
  end
  settle();
  finish_test("data_buf_write_row_force");
endtask

// A line written by a requester and a snooper, never read, then allocated four times without a
// write, comes back to the same generation. Its next use starts with a plain write again.
task automatic test_four_allocations();
  int line = 30;
  start_test();
  plan.allocate(line, use_of(line_use::SNP_FIRST, line_use::SNP_FIRST, 32'h0000_f00f, 32'h00ff_0000
                ));
  write_line(line);
  repeat (3) plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
  plan.allocate(line, use_of(line_use::SNP_FIRST, line_use::REQ_FIRST, 32'h0000_0f0f, 32'hff00_00f0
                ));
  write_line(line);
  read_beat(line, 0);
  read_beat(line, 1);
  settle();
  finish_test("data_buf_four_allocations");
endtask

// Register contents from before a reset, with the two row copies and the two pointer copies
// apart, raise nothing once reset is applied.
task automatic test_power_up_state();
  errors = 0;
  idle_inputs();
  force u_dut.wr_line_reg = 7'h15;
  force u_dut.wr_line_copy_reg = 7'h6a;
  force u_dut.fifo_push_ptr_copy_reg = 5'h13;
  @(negedge clk);
  release u_dut.wr_line_reg;
  release u_dut.wr_line_copy_reg;
  release u_dut.fifo_push_ptr_copy_reg;
  apply_reset(2);
  repeat (DB_SWEEP) step();
  settle();
  finish_test("data_buf_power_up_state");
endtask

// R2 broken on purpose: a merge and a W read of the same beat compared together. The merge
// takes the read port and the W beat reads the same row, so only the fatal cause shows. The
// checker's R2 assertion is turned off by a plusarg for this run.
task automatic test_r2_collision();
  int line = 6;
  longint compare;
  w_read_t read;
  start_test();
  plan.allocate(line, use_of(line_use::SNP_FIRST, line_use::FULL, 32'h0000_000f, '0));
  while (!plan.write_fits(line, 0)) step();
  void'(plan.plan_write(line, 0, plan.random_beat()));
  repeat (DB_CMD_LAT + DB_GAP) step();
  compare = plan.now + DB_CMD_LAT;
  plan.now = compare;
  read = plan.plan_read(line, 0);
  plan.now = compare - DB_CMD_LAT;
  void'(plan.plan_write(line, 0, plan.random_beat()));
  plan.fatal_addr_at[compare+1] = 1'b1;
  step();
  write_line(line);
  read_beat(line, 1);
  settle();
  finish_test("data_buf_r2_collision");
endtask

// With the fence up, a write command and an R beat are dropped: the line keeps its bytes and
// the next R beat takes the same slot.
task automatic test_fence();
  int line = 4;
  int slot;
  write_cmd_t cmd;
  md_read_t read;
  start_test();
  plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
  write_line(line);

  cmd.line = line;
  cmd.beat = 1'b0;
  cmd.gen = plan.lines[line].gen;
  cmd.take = '1;
  cmd.merge = '0;
  cmd.addr = plan.lines[line].addr;
  plan.sdat_at[plan.now] = plan.random_beat();
  plan.dbw_at[plan.now+DB_CMD_LAT] = cmd;
  repeat (DB_CMD_LAT) step();
  fence = 1'b1;
  plan.push_at[plan.now] = plan.random_beat();
  step();
  fence = 1'b0;

  slot  = plan.plan_push(plan.random_beat());
  step();
  while (!plan.md_fits(slot)) step();
  read = plan.plan_md(slot);
  step();
  repeat (DB_GAP) step();
  read_beat(line, 0);
  read_beat(line, 1);
  settle();
  finish_test("data_buf_fence");
endtask

// A merge one, two and three cycles behind the first write of its beat: the first two meet the
// earlier write still on its way to the macros.
task automatic test_merge_close();
  start_test();
  for (int round = 0; round < 12; round++) begin
    int line = round;
    int gap = 1 + round % 3;
    plan.allocate(
        line, use_of(
        line_use::REQ_FIRST, line_use::SNP_FIRST, {$urandom} | 32'h1, {$urandom} & ~32'h0100_0000));
    for (int beat = 0; beat < 2; beat++) begin
      void'(plan.plan_write(line, beat, plan.random_beat()));
      repeat (gap) step();
      void'(plan.plan_write(line, beat, plan.random_beat()));
      step();
    end
    read_beat(line, 0);
    read_beat(line, 1);
  end
  settle();
  finish_test("data_buf_merge_close");
endtask

// Reads of rows that no write reached since reset find the poison word: uncorrectable against
// generation 00 with syndrome 0x05, and against any other generation.
task automatic test_poison();
  start_test();
  for (int round = 0; round < 4; round++) begin
    int line = 16 + round;
    int beat = round % 2;
    line_state state = plan.lines[line];
    state.gen = round < 2 ? 2'b00 : 2'b01;
    state.in_use = 1'b1;
    state.writes[beat] = 1;
    state.valid[beat] = '1;
    state.damaged[beat] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      state.damage[beat][w] = WORD_UE;
      state.damage_syndrome[beat][w] = round < 2 ? 8'h05 : -1;
    end
    read_beat(line, beat);
  end
  settle();
  finish_test("data_buf_poison");
endtask

// A row-address fault on one macro column during a W read: the words with bits in that column
// are mismatched by the row-index check, whatever their code says.
task automatic test_row_fault_column();
  start_test();
  for (int column = 0; column < 6; column++) begin
    int line = 2 * column;
    int other = line ^ 1;
    int beat = column % 2;
    plan.allocate(line, use_of(line_use::FULL, line_use::FULL, '0, '0));
    plan.allocate(other, use_of(line_use::FULL, line_use::FULL, '0, '0));
    write_line(line);
    write_line(other);
    plan.lines[line].damaged[beat] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      bit hit = 72 * w <= 48 * column + 47 && 48 * column <= 72 * w + 71;
      plan.lines[line].damage[beat][w] = hit ? WORD_MISMATCH : WORD_CLEAN;
      plan.lines[line].damage_syndrome[beat][w] = -1;
    end
    while (!plan.read_fits(line, beat)) step();
    void'(plan.plan_read(line, beat));
    step();
    force_row_fault(beat, column, 7'h01);
    step();
    release_row_fault();
    read_beat(line, 1 - beat);
    read_beat(other, 0);
    read_beat(other, 1);
  end
  settle();
  finish_test("data_buf_row_fault_column");
endtask

// Resets in mid-traffic, each followed by an access in the first cycle after it
task automatic test_reset_traffic();
  start_test();
  for (int round = 0; round < 4; round++) begin
    int line;
    run_random(300 + $urandom_range(300), 80, 60, 50, 50);
    apply_reset(2 + $urandom_range(3));
    while (plan.now + DB_CMD_LAT < plan.quiet_until) step();
    line = $urandom_range(DB_LINES - 1);
    plan.allocate(line, use_of(line_use::FULL, line_use::SNP_FIRST, '0, {$urandom} | 1));
    void'(plan.plan_write(line, 0, plan.random_beat()));
    while (plan.now < plan.quiet_until) step();
    void'(plan.plan_push(plan.random_beat()));
    step();
  end
  drain();
  finish_test("data_buf_reset_traffic");
endtask

initial begin
  plan = new();
  for (int d = 0; d < 64; d++) begin
    probe_data = 64'(1) << d;
    #1 data_column[d] = probe_check;
  end
  @(negedge clk);

  if ($test$plusargs("dbuf_allow_r2_collision")) begin
    test_r2_collision();
  end else begin
    test_power_up_state();
    test_random_traffic();
    test_merge_orders();
    test_merge_close();
    test_poison();
    test_w_upset(1'b0, "data_buf_ce_w");
    test_w_upset(1'b1, "data_buf_ue_w");
    test_fence();
    test_merge_fault(MERGE_CE, "data_buf_ce_merge");
    test_merge_fault(MERGE_UE, "data_buf_ue_merge");
    test_merge_fault(MERGE_GEN, "data_buf_gen_merge");
    test_gen_force();
    test_row_fault();
    test_row_fault_column();
    test_write_row_force();
    test_fifo_upset(1'b0, "data_buf_ce_mdat");
    test_fifo_upset(1'b1, "data_buf_ue_mdat");
    test_fifo_ptr_force();
    test_fifo_lost_push();
    test_fifo_poison();
    test_array();
    test_reset_traffic();
    test_four_allocations();
  end

  $display("%0d writes (%0d merges), %0d W reads, %0d R pushes, %0d CompData reads",
           plan.writes_done, plan.merges_done, plan.reads_done, plan.pushes_done, plan.md_done);
  if (failed != 0) begin
    $display("FAIL tb_data_buf: %0d of %0d tests failed", failed, tests_done);
    $fatal(1, "line-data buffer test failed");
  end
  $display("PASS tb_data_buf: %0d tests", passed);
  $finish;
end

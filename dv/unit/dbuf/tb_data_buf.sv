// Line-data buffer unit testbench

`include "chx_defines.vh"
`include "dbuf_model.svh"

module tb_data_buf;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fence = 1'b0;

  logic s_dat_valid = 1'b0;
  beat_t s_dat_data;
  logic dbw_valid = 1'b0;
  logic [`CHX_DBL_W-1:0] dbw_line;
  logic dbw_beat;
  gen_t dbw_gen;
  mask_t dbw_take;
  logic [3:0] dbw_merge;
  addr_t dbw_addr;
  logic wrd_valid = 1'b0;
  logic [`CHX_DBL_W-1:0] wrd_line;
  logic wrd_beat;
  gen_t wrd_gen;
  mask_t wrd_strb;
  logic wrd_last;
  addr_t wrd_addr;
  logic wq_valid;
  logic [`CHX_DCODE_W-1:0] wq_code;
  logic [`CHX_DBL_W+2:0] wq_fold;
  logic [3:0] wq_row_mismatch;
  mask_t wq_strb;
  logic wq_last;
  addr_t wq_addr;
  logic r_push = 1'b0;
  beat_t r_data;
  logic md_valid = 1'b0;
  logic [`CHX_RDF_W+1:0] md_slot;
  logic md_beat;
  addr_t md_addr;
  beat_t md_data;
  logic md_ce;
  logic md_ue;
  logic md_mismatch;
  logic test_start = 1'b0;
  logic test_double = 1'b0;
  logic [8:0] test_bit0 = '0;
  logic [8:0] test_bit1 = '0;
  logic test_beat = 1'b0;
  logic test_busy;
  logic test_done;
  logic ev_dce_valid;
  logic ev_due_valid;
  logic ev_d_mismatch;
  logic [1:0] ev_d_port;
  addr_t ev_d_addr;
  logic ev_d_beat;
  logic [1:0] ev_d_word;
  logic [7:0] ev_d_syndrome;
  logic [1:0] ev_dce_word;
  logic [7:0] ev_dce_syndrome;
  logic [2:0] ev_dce_count;
  logic [2:0] ev_due_count;
  logic fatal_data_ue;
  logic fatal_data_addr;

  // W port decoders, standing in for the port buffer's. A word whose row index was wrong counts
  // as a mismatch only.
  beat_t wq_data;
  logic [31:0] wq_syndrome;
  logic [3:0] wq_ce;
  logic [3:0] wq_ue;
  logic [3:0] wq_mismatch;
  logic [3:0] wq_words;

  // folded bits of a word: line, beat, generation bit 0, word, generation bit 1
  function automatic logic [`CHX_DFOLD_W-1:0] fold_of(int word, logic [`CHX_DBL_W+2:0] place);
    return {place[`CHX_DBL_W+2], 2'(word), place[`CHX_DBL_W+1:0]};
  endfunction

  for (genvar w = 0; w < 4; w++) begin : g_wq_dec
    chx_ecc72_dec u_dec (
        .data    (wq_code[w*72+:64]),
        .check   (wq_code[w*72+64+:8]),
        .fold    (fold_of(w, wq_fold)),
        .data_out(wq_data[w*64+:64]),
        .syndrome(wq_syndrome[w*8+:8]),
        .ce      (wq_ce[w]),
        .ue      (wq_ue[w]),
        .mismatch(wq_mismatch[w])
    );
    assign wq_words[w] = |wq_strb[w*8+:8];
  end

  // data columns of the code, read off an encoder
  logic [63:0] probe_data = '0;
  logic [7:0] probe_check;
  logic [7:0] data_column[64];

  chx_ecc72_enc u_probe (
      .data (probe_data),
      .check(probe_check)
  );

  always #5 clk = ~clk;

  chx_data_buf #(
      .SPARE_LINE(DB_SPARE_LINE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fence          (fence),
      .s_dat_valid    (s_dat_valid),
      .s_dat_data     (s_dat_data),
      .dbw_valid      (dbw_valid),
      .dbw_line       (dbw_line),
      .dbw_beat       (dbw_beat),
      .dbw_gen        (dbw_gen),
      .dbw_take       (dbw_take),
      .dbw_merge      (dbw_merge),
      .dbw_addr       (dbw_addr),
      .wrd_valid      (wrd_valid),
      .wrd_line       (wrd_line),
      .wrd_beat       (wrd_beat),
      .wrd_gen        (wrd_gen),
      .wrd_strb       (wrd_strb),
      .wrd_last       (wrd_last),
      .wrd_addr       (wrd_addr),
      .wq_valid       (wq_valid),
      .wq_code        (wq_code),
      .wq_fold        (wq_fold),
      .wq_strb        (wq_strb),
      .wq_row_mismatch(wq_row_mismatch),
      .wq_last        (wq_last),
      .wq_addr        (wq_addr),
      .wp_valid       (wq_valid),
      .wp_ce          (wq_ce & ~wq_row_mismatch & wq_words),
      .wp_ue          (wq_ue & ~wq_row_mismatch & wq_words),
      .wp_mismatch    ((wq_mismatch | wq_row_mismatch) & wq_words),
      .wp_syndrome    (wq_syndrome),
      .wp_addr        (wq_addr),
      .wp_beat        (wq_fold[`CHX_DBL_W]),
      .r_push         (r_push),
      .r_data         (r_data),
      .md_valid       (md_valid),
      .md_slot        (md_slot),
      .md_beat        (md_beat),
      .md_addr        (md_addr),
      .md_data        (md_data),
      .md_ce          (md_ce),
      .md_ue          (md_ue),
      .md_mismatch    (md_mismatch),
      .test_start     (test_start),
      .test_double    (test_double),
      .test_bit0      (test_bit0),
      .test_bit1      (test_bit1),
      .test_beat      (test_beat),
      .test_busy      (test_busy),
      .test_done      (test_done),
      .ev_dce_valid   (ev_dce_valid),
      .ev_due_valid   (ev_due_valid),
      .ev_d_mismatch  (ev_d_mismatch),
      .ev_d_port      (ev_d_port),
      .ev_d_addr      (ev_d_addr),
      .ev_d_beat      (ev_d_beat),
      .ev_d_word      (ev_d_word),
      .ev_d_syndrome  (ev_d_syndrome),
      .ev_dce_word    (ev_dce_word),
      .ev_dce_syndrome(ev_dce_syndrome),
      .ev_dce_count   (ev_dce_count),
      .ev_due_count   (ev_due_count),
      .fatal_data_ue  (fatal_data_ue),
      .fatal_data_addr(fatal_data_addr)
  );

  dbuf_plan plan;
  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  bit test_event_due;
  bit test_event_pending;
  event_t test_event;
  int tests_done = 0;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Cycle loop: a test plans the current cycle, then steps

  task automatic drive_inputs();
    longint now = plan.now;
    s_dat_valid = plan.sdat_at.exists(now);
    s_dat_data  = s_dat_valid ? plan.sdat_at[now] : plan.random_beat();
    dbw_valid   = plan.dbw_at.exists(now);
    if (dbw_valid) begin
      dbw_line  = plan.dbw_at[now].line;
      dbw_beat  = plan.dbw_at[now].beat;
      dbw_gen   = plan.dbw_at[now].gen;
      dbw_take  = plan.dbw_at[now].take;
      dbw_merge = plan.dbw_at[now].merge;
      dbw_addr  = plan.dbw_at[now].addr;
    end
    wrd_valid = plan.wrd_at.exists(now);
    if (wrd_valid) begin
      wrd_line = plan.wrd_at[now].line;
      wrd_beat = plan.wrd_at[now].beat;
      wrd_gen  = plan.wrd_at[now].gen;
      wrd_strb = plan.wrd_at[now].strb;
      wrd_last = plan.wrd_at[now].last;
      wrd_addr = plan.wrd_at[now].addr;
    end
    r_push   = plan.push_at.exists(now);
    r_data   = r_push ? plan.push_at[now] : plan.random_beat();
    md_valid = plan.md_at.exists(now);
    if (md_valid) begin
      md_slot = {plan.md_at[now].gen, 3'(plan.md_at[now].slot)};
      md_beat = plan.md_at[now].beat;
      md_addr = plan.md_at[now].addr;
    end
  endtask

  task automatic check_md();
    md_read_t read;
    if (!plan.md_at.exists(plan.now)) begin
      if (md_ce || md_ue || md_mismatch) error("m_dat flags without a CompData read");
      return;
    end
    read = plan.md_at[plan.now];
    if (md_ce !== read.ce || md_ue !== read.ue || md_mismatch !== read.mismatch) begin
      error($sformatf(
            "slot %0d: ce/ue/mismatch %b%b%b, expected %b%b%b",
            read.slot,
            md_ce,
            md_ue,
            md_mismatch,
            read.ce,
            read.ue,
            read.mismatch
            ));
    end
    if (!read.ue && !read.mismatch && md_data !== read.data) begin
      error($sformatf("slot %0d: m_dat payload differs", read.slot));
    end
  endtask

  task automatic check_wq();
    w_read_t read;
    if (!plan.wq_expect.exists(plan.now)) begin
      if (wq_valid) error("W port-buffer push without a W command");
      return;
    end
    read = plan.wq_expect[plan.now];
    plan.wq_expect.delete(plan.now);
    if (wq_valid !== 1'b1) begin
      error($sformatf("line %0d beat %0d: no W push", read.line, read.beat));
      return;
    end
    if (wq_fold !== {read.gen, read.beat, read.line} || wq_strb !== read.strb ||
        wq_last !== read.last || wq_addr !== read.addr) begin
      error($sformatf("line %0d beat %0d: W push fields differ", read.line, read.beat));
    end
    for (int w = 0; w < 4; w++) begin
      bit ok;
      case (read.status[w])
        WORD_CLEAN: ok = !wq_ce[w] && !wq_ue[w] && !wq_mismatch[w] && !wq_row_mismatch[w];
        WORD_CE: ok = wq_ce[w];
        WORD_UE: ok = wq_ue[w];
        WORD_MISMATCH: ok = wq_mismatch[w] || wq_row_mismatch[w];
        default: ok = 1'b1;
      endcase
      if (!ok) begin
        error($sformatf(
              "line %0d beat %0d word %0d: ce/ue/mismatch %b%b%b, expected %s",
              read.line,
              read.beat,
              w,
              wq_ce[w],
              wq_ue[w],
              wq_mismatch[w],
              read.status[w].name()
              ));
      end
      if (read.status[w] inside {WORD_CLEAN, WORD_CE}) begin
        for (int b = w * 8; b < w * 8 + 8; b++) begin
          if (read.strb[b] && wq_data[b*8+:8] !== read.data[b*8+:8]) begin
            error($sformatf(
                  "line %0d beat %0d byte %0d: %h, expected %h",
                  read.line,
                  read.beat,
                  b,
                  wq_data[b*8+:8],
                  read.data[b*8+:8]
                  ));
          end
        end
      end
    end
  endtask

  function automatic bit event_matches(event_t entry);
    if (ev_dce_valid !== entry.dce || ev_due_valid !== entry.due) return 0;
    if (ev_d_port != entry.port || ev_d_addr != entry.addr || ev_d_beat != entry.beat) return 0;
    if (entry.dce) begin
      if (ev_dce_word != entry.dce_word || ev_dce_count != entry.dce_count) return 0;
      if (entry.dce_syndrome >= 0 && ev_dce_syndrome != entry.dce_syndrome[7:0]) return 0;
    end
    if (entry.due) begin
      if (ev_d_word != entry.due_word || ev_due_count != entry.due_count) return 0;
      if (ev_d_mismatch != entry.due_mismatch) return 0;
      if (entry.due_syndrome >= 0 && ev_d_syndrome != entry.due_syndrome[7:0]) return 0;
    end
    return 1;
  endfunction

  task automatic check_events();
    bit seen = ev_dce_valid || ev_due_valid;
    if (test_done) begin
      if (test_event_pending) begin
        if (!seen || !event_matches(test_event)) error("array test: event missing or wrong");
        seen = 1'b0;
      end else if (seen) begin
        error("array test: event without a flipped bit");
        seen = 1'b0;
      end
      test_event_pending = 1'b0;
    end
    if (plan.events.size() != 0 && plan.events[0].cycle == plan.now) begin
      event_t entry = plan.events.pop_front();
      if (!seen || !event_matches(entry)) begin
        error($sformatf(
              "event port %0d: seen %b%b port %0d addr %h beat %0d word %0d/%0d syn %h/%h count %0d/%0d",
              entry.port,
              ev_dce_valid,
              ev_due_valid,
              ev_d_port,
              ev_d_addr,
              ev_d_beat,
              ev_dce_word,
              ev_d_word,
              ev_dce_syndrome,
              ev_d_syndrome,
              ev_dce_count,
              ev_due_count
              ));
      end
    end else if (seen) begin
      error($sformatf(
            "unexpected event: port %0d word %0d due %b", ev_d_port, ev_d_word, ev_due_valid));
    end
  endtask

  task automatic check_fatal();
    bit expect_ue = plan.fatal_ue_at.exists(plan.now);
    bit expect_addr = plan.fatal_addr_at.exists(
        plan.now
    ) || (plan.fatal_addr_from >= 0 && plan.now >= plan.fatal_addr_from &&
          (plan.fatal_addr_until < 0 || plan.now <= plan.fatal_addr_until));
    if (fatal_data_ue !== expect_ue) error($sformatf("fatal_data_ue %b", fatal_data_ue));
    if (fatal_data_addr !== expect_addr) error($sformatf("fatal_data_addr %b", fatal_data_addr));
  endtask

  // The cycle's work runs in one process of its own, so that each call of step() stays small
  // in the generated model.
  event step_request;
  event step_done;

  always begin
    @(step_request);
    drive_inputs();
    #1;
    check_md();
    @(negedge clk);
    cycle++;
    plan.now = cycle;
    check_wq();
    check_events();
    check_fatal();
    ->step_done;
  end

  task automatic step();
    ->step_request;
    @(step_done);
  endtask

  task automatic idle_inputs();
    s_dat_valid = 1'b0;
    dbw_valid = 1'b0;
    wrd_valid = 1'b0;
    r_push = 1'b0;
    md_valid = 1'b0;
    test_start = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    idle_inputs();
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    plan.reset(cycle);
    test_event_pending = 1'b0;
  endtask

  // every test starts from a reset and waits for the reset sweep
  task automatic start_test();
    errors = 0;
    apply_reset(3);
    repeat (DB_SWEEP) step();
  endtask

  task automatic finish_test(string name);
    repeat (12) step();
    if (plan.events.size() != 0) error($sformatf("%0d events never seen", plan.events.size()));
    if (test_busy) error("array test still busy");
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    tests_done++;
  endtask

  //--------------------------------------------------------------------------------------------
  // Fault helpers

  function automatic int code_syndrome(int code_bit);
    int bit_in_word = code_bit % 72;
    return bit_in_word < 64 ? int'(data_column[bit_in_word]) : 1 << (bit_in_word - 64);
  endfunction

  // flips code bit j of a stored beat, in macro column j / 48
  task automatic flip_buffer_bit(int line, int beat, int code_bit);
    int column = code_bit / 48;
    int position = code_bit % 48;
    case (beat * 6 + column)
      0: u_dut.u_bank0_w0.u_macro.mem[line][position] ^= 1'b1;
      1: u_dut.u_bank0_w1.u_macro.mem[line][position] ^= 1'b1;
      2: u_dut.u_bank0_w2.u_macro.mem[line][position] ^= 1'b1;
      3: u_dut.u_bank0_w3.u_macro.mem[line][position] ^= 1'b1;
      4: u_dut.u_bank0_w4.u_macro.mem[line][position] ^= 1'b1;
      5: u_dut.u_bank0_w5.u_macro.mem[line][position] ^= 1'b1;
      6: u_dut.u_bank1_w0.u_macro.mem[line][position] ^= 1'b1;
      7: u_dut.u_bank1_w1.u_macro.mem[line][position] ^= 1'b1;
      8: u_dut.u_bank1_w2.u_macro.mem[line][position] ^= 1'b1;
      9: u_dut.u_bank1_w3.u_macro.mem[line][position] ^= 1'b1;
      10: u_dut.u_bank1_w4.u_macro.mem[line][position] ^= 1'b1;
      default: u_dut.u_bank1_w5.u_macro.mem[line][position] ^= 1'b1;
    endcase
  endtask

  // row-address fault on one macro column of a bank, or on all six for a column of -1
  task automatic force_row_fault(int beat, int column, logic [6:0] mask);
    if (beat == 0) begin
      if (column < 0 || column == 0) force u_dut.u_bank0_w0.u_macro.row_fault = mask;
      if (column < 0 || column == 1) force u_dut.u_bank0_w1.u_macro.row_fault = mask;
      if (column < 0 || column == 2) force u_dut.u_bank0_w2.u_macro.row_fault = mask;
      if (column < 0 || column == 3) force u_dut.u_bank0_w3.u_macro.row_fault = mask;
      if (column < 0 || column == 4) force u_dut.u_bank0_w4.u_macro.row_fault = mask;
      if (column < 0 || column == 5) force u_dut.u_bank0_w5.u_macro.row_fault = mask;
    end else begin
      if (column < 0 || column == 0) force u_dut.u_bank1_w0.u_macro.row_fault = mask;
      if (column < 0 || column == 1) force u_dut.u_bank1_w1.u_macro.row_fault = mask;
      if (column < 0 || column == 2) force u_dut.u_bank1_w2.u_macro.row_fault = mask;
      if (column < 0 || column == 3) force u_dut.u_bank1_w3.u_macro.row_fault = mask;
      if (column < 0 || column == 4) force u_dut.u_bank1_w4.u_macro.row_fault = mask;
      if (column < 0 || column == 5) force u_dut.u_bank1_w5.u_macro.row_fault = mask;
    end
  endtask

  task automatic release_row_fault();
    release u_dut.u_bank0_w0.u_macro.row_fault;
    release u_dut.u_bank0_w1.u_macro.row_fault;
    release u_dut.u_bank0_w2.u_macro.row_fault;
    release u_dut.u_bank0_w3.u_macro.row_fault;
    release u_dut.u_bank0_w4.u_macro.row_fault;
    release u_dut.u_bank0_w5.u_macro.row_fault;
    release u_dut.u_bank1_w0.u_macro.row_fault;
    release u_dut.u_bank1_w1.u_macro.row_fault;
    release u_dut.u_bank1_w2.u_macro.row_fault;
    release u_dut.u_bank1_w3.u_macro.row_fault;
    release u_dut.u_bank1_w4.u_macro.row_fault;
    release u_dut.u_bank1_w5.u_macro.row_fault;
  endtask

  function automatic line_use use_of(line_use::kind_e kind0, line_use::kind_e kind1, mask_t mask0,
                                     mask_t mask1);
    line_use use_plan = new();
    use_plan.kind[0] = kind0;
    use_plan.kind[1] = kind1;
    use_plan.req_mask[0] = mask0;
    use_plan.req_mask[1] = mask1;
    use_plan.word_sel = '{4'b0000, 4'b0000};
    use_plan.post_randomize();
    return use_plan;
  endfunction

  // issues every write of the line, then steps until the last one is written
  task automatic write_line(int line);
    for (int beat = 0; beat < 2; beat++) begin
      while (plan.lines[line].takes[beat].size() != 0) begin
        while (!plan.write_fits(line, beat)) step();
        void'(plan.plan_write(line, beat, plan.random_beat()));
        step();
      end
    end
    repeat (DB_CMD_LAT + DB_GAP) step();
  endtask

  task automatic read_beat(int line, int beat);
    while (!plan.read_fits(line, beat)) step();
    void'(plan.plan_read(line, beat));
    step();
  endtask

  task automatic settle();
    repeat (DB_CMD_LAT + DB_GAP + 4) step();
  endtask

  `include "dbuf_tests_fifo.svh"
  `include "dbuf_tests.svh"

endmodule

// Unit test of the data array test in chx_fault_inject, with a stub of the buffer's test port

`include "chx_defines.vh"

module tb_data_inject;

  localparam int DbitW = 9;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic safe;
  logic arm;
  logic double_bit;
  logic [DbitW-1:0] bit0;
  logic [DbitW-1:0] bit1;
  logic beat;
  logic test_busy;
  logic test_done;

  wire [3:0] inj_fired;
  wire test_start;
  wire test_double;
  wire [DbitW-1:0] test_bit0;
  wire [DbitW-1:0] test_bit1;
  wire test_beat;

  wire [`CHX_RAM_W-1:0] unused_wr_data;
  wire [`CHX_RAM_W-1:0] unused_rd_data;
  wire [`CHX_CMP_GROUPS-1:0] unused_invert;
  wire unused_nofence;
  wire unused_flip_main;
  wire unused_flip_shadow;
  wire [`CHX_PIPE_BIT_W-1:0] unused_flip_bit;

  chx_fault_inject dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .safe             (safe),
      .cmp_en           (1'b1),
      .inj_array_arm    (1'b0),
      .inj_array_target (`CHX_INJ_ARRAY_WRITE),
      .inj_array_set    ('0),
      .inj_array_way    (4'd0),
      .inj_array_bit0   (6'd0),
      .inj_array_bit1   (6'd0),
      .inj_array_double (1'b0),
      .inj_data_arm     (arm),
      .inj_data_double  (double_bit),
      .inj_data_bit0    (bit0),
      .inj_data_bit1    (bit1),
      .inj_data_beat    (beat),
      .inj_cmp_arm      (1'b0),
      .inj_cmp_group    ('0),
      .inj_cmp_fence    (1'b0),
      .inj_pipe_arm     (1'b0),
      .inj_pipe_shadow  (1'b0),
      .inj_pipe_bit     ('0),
      .inj_pipe_trigger ('0),
      .inj_pipe_count   (16'd0),
      .inj_fired        (inj_fired),
      .test_start       (test_start),
      .test_double      (test_double),
      .test_bit0        (test_bit0),
      .test_bit1        (test_bit1),
      .test_beat        (test_beat),
      .test_busy        (test_busy),
      .test_done        (test_done),
      .wr_en            (1'b0),
      .wr_bank          ('0),
      .wr_index         ('0),
      .wr_data_in       ('0),
      .wr_data_out      (unused_wr_data),
      .rd_en            (1'b0),
      .rd_bank          ('0),
      .rd_index         ('0),
      .rd_data_in       ('0),
      .rd_data_out      (unused_rd_data),
      .group_quiet      ('0),
      .cmp_invert       (unused_invert),
      .cmp_test_nofence (unused_nofence),
      .main_m_rsp_valid (1'b0),
      .main_m_rsp_opcode('0),
      .main_m_snp_valid (1'b0),
      .main_acc_valid   (1'b0),
      .pipe_flip_main   (unused_flip_main),
      .pipe_flip_shadow (unused_flip_shadow),
      .pipe_flip_bit    (unused_flip_bit)
  );

  int errors = 0;
  int passed = 0;
  int failed = 0;
  string test_name;

  function automatic void error(string what);
    errors++;
    if (errors <= 10) $display("[%0t] FAIL %s: %s", $time, test_name, what);
  endfunction

  int edge_count;

  always @(posedge clk) edge_count++;

  // Buffer stub: busy from the cycle after a start, for a random length, then done for one cycle
  int busy_left;
  int busy_min = 2;
  int busy_max = 12;
  bit [19:0] running_params;
  bit stub_running;

  always @(posedge clk) begin
    #1;
    test_done = 0;
    if (!rst_n) begin
      test_busy = 0;
      stub_running = 0;
    end else if (stub_running) begin
      if ({test_double, test_bit0, test_bit1, test_beat} != running_params)
        error("test parameters changed while the buffer ran the test");
      if (busy_left == 0) begin
        test_done = 1;
        test_busy = 0;
        stub_running = 0;
      end else busy_left--;
    end
  end

  // Expected behaviour: a start seen after edge e carries the parameters of the last arm taken
  // at an edge before e, and every arm taken before e is used up by it. A later arm waits for
  // the next start. Fired follows done by one cycle.
  bit [19:0] arm_params[$];
  int arm_edge[$];
  int starts;
  int fired_count;
  int done_count;
  bit done_last;

  always @(negedge clk) begin
    if (rst_n) begin
      if (test_start) begin
        bit [19:0] expected;
        bit found;
        expected = '0;
        found = 0;
        starts++;
        while (arm_edge.size() > 0 && arm_edge[0] < edge_count) begin
          void'(arm_edge.pop_front());
          expected = arm_params.pop_front();
          found = 1;
        end
        if (!found) error("start without an arm");
        if (safe) error("start while fenced");
        if (test_busy) error("start while the buffer is busy");
        if ({test_double, test_bit0, test_bit1, test_beat} != expected)
          error($sformatf("start with %h, armed %h", {test_double, test_bit0, test_bit1, test_beat},
                          expected));
        running_params = {test_double, test_bit0, test_bit1, test_beat};
        stub_running = 1;
        busy_left = $urandom_range(busy_min, busy_max);
        test_busy = 1;
      end
      if (inj_fired[3] !== done_last) error($sformatf("fired %b, done a cycle before %b", inj_fired[3],
                                                      done_last));
      if (inj_fired[2:0] !== 3'b000) error("another injection fired");
      fired_count += inj_fired[3];
      done_count += test_done;
      done_last = test_done;
    end
  end

  task automatic next_cycle(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  // One arm pulse, seen by the controller at the next edge
  task automatic arm_test();
    double_bit = 1'($urandom);
    bit0 = DbitW'($urandom % 300);
    bit1 = DbitW'($urandom % 300);
    beat = 1'($urandom);
    arm = 1;
    next_cycle();
    arm_params.push_back({double_bit, bit0, bit1, beat});
    arm_edge.push_back(edge_count);
    arm = 0;
    double_bit = 1'($urandom);
    bit0 = DbitW'($urandom);
    bit1 = DbitW'($urandom);
    beat = 1'($urandom);
  endtask

  task automatic do_reset();
    rst_n = 0;
    safe = 0;
    arm = 0;
    next_cycle(3);
    rst_n = 1;
    arm_params.delete();
    arm_edge.delete();
    done_last = 0;
    next_cycle();
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    starts = 0;
    fired_count = 0;
    done_count = 0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;
  endtask

  initial begin
    test_busy = 0;
    test_done = 0;
    double_bit = 0;
    bit0 = 0;
    bit1 = 0;
    beat = 0;
    do_reset();

    // One test after another, each armed when the previous one has fired
    begin_test("data_test_single");
    for (int n = 0; n < 40; n++) begin
      arm_test();
      fork
        begin
          wait (fired_count == n + 1);
        end
        begin
          next_cycle(60);
        end
      join_any
      disable fork;
      next_cycle($urandom_range(0, 3));
    end
    if (starts != 40 || fired_count != 40 || arm_edge.size() != 0)
      error($sformatf("%0d starts and %0d fired for 40 arms", starts, fired_count));
    end_test();

    // Arms while a test runs: the next test starts after done, with the last arm's parameters
    begin_test("data_test_rearm");
    for (int n = 0; n < 30; n++) begin
      arm_test();
      next_cycle($urandom_range(1, 4));
      repeat ($urandom_range(1, 3)) arm_test();
      next_cycle(40);
    end
    // an arm that comes after the second start of a round starts a third test
    if (starts < 60 || fired_count != starts || arm_edge.size() != 0)
      error($sformatf("%0d starts, %0d fired and %0d arms unused", starts, fired_count,
                      arm_edge.size()));
    end_test();

    // A fenced slice starts no test, and a reset disarms it
    begin_test("data_test_fenced");
    safe = 1;
    arm_test();
    next_cycle(30);
    if (starts != 0) error("a fenced slice started a test");
    do_reset();
    next_cycle(30);
    if (starts != 0) error("a test started after reset");
    end_test();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

// Tag RAM unit test: whole-row writes, read timing and row-address faults in each macro

`include "chx_defines.vh"

module tb_tag_ram;

  localparam NUM_BANKS = 4;
  localparam NUM_SETS = `CHX_NUM_SETS;

  logic clk = 1'b0;
  logic rd_en = 1'b0;
  logic [`CHX_BANK_W-1:0] rd_bank = '0;
  logic [`CHX_INDEX_W-1:0] rd_index = '0;
  logic [`CHX_RAM_W-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [`CHX_BANK_W-1:0] wr_bank = '0;
  logic [`CHX_INDEX_W-1:0] wr_index = '0;
  logic [`CHX_RAM_W-1:0] wr_data = '0;

  logic [7:0] fault_mask;
  int fault_macro = -1;

  always #1 clk = ~clk;

  chx_tag_ram u_dut (
      .clk     (clk),
      .rd_en   (rd_en),
      .rd_bank (rd_bank),
      .rd_index(rd_index),
      .rd_data (rd_data),
      .wr_en   (wr_en),
      .wr_bank (wr_bank),
      .wr_index(wr_index),
      .wr_data (wr_data)
  );

  // Reference contents, indexed by set
  logic [`CHX_RAM_W-1:0] model[NUM_SETS];

  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic logic [`CHX_RAM_W-1:0] random_word(int set);
    logic [`CHX_RAM_W-1:0] word;
    for (int i = 0; i < `CHX_RAM_W; i += 32) word[i+:32] = $urandom;
    word[`CHX_RAM_M0_SET] = set[`CHX_SET_W-1:0];
    word[`CHX_RAM_M1_SET] = set[`CHX_SET_W-1:0];
    word[`CHX_RAM_M2_SET] = set[`CHX_SET_W-1:0];
    return word;
  endfunction

  function automatic logic [`CHX_SET_W-1:0] set_field(logic [`CHX_RAM_W-1:0] word, int macro);
    case (macro)
      0: return word[`CHX_RAM_M0_SET];
      1: return word[`CHX_RAM_M1_SET];
      default: return word[`CHX_RAM_M2_SET];
    endcase
  endfunction

  task automatic step;
    @(negedge clk);
  endtask

  task automatic idle;
    rd_en = 1'b0;
    wr_en = 1'b0;
  endtask

  task automatic write_set(int set, logic [`CHX_RAM_W-1:0] word);
    wr_en    = 1'b1;
    wr_bank  = set[`CHX_BANK_W-1:0];
    wr_index = set[`CHX_SET_W-1:`CHX_BANK_W];
    wr_data  = word;
    model[set] = word;
  endtask

  task automatic read_set(int set);
    rd_en    = 1'b1;
    rd_bank  = set[`CHX_BANK_W-1:0];
    rd_index = set[`CHX_SET_W-1:`CHX_BANK_W];
  endtask

  task automatic expect_word(string what, logic [`CHX_RAM_W-1:0] expected);
    if (rd_data !== expected) begin
      errors++;
      if (errors < 10) $display("FAIL %s: read data differs from the model", what);
    end
  endtask

  task automatic finish_test(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // One macro's row decoder gets a fault
  task automatic set_fault(int macro, logic [7:0] mask);
    fault_mask = mask;
    case (macro)
      0: force u_dut.g_bank[0].g_macro[0].u_ram.u_macro.addr_fault = fault_mask;
      1: force u_dut.g_bank[0].g_macro[1].u_ram.u_macro.addr_fault = fault_mask;
      2: force u_dut.g_bank[0].g_macro[2].u_ram.u_macro.addr_fault = fault_mask;
      3: force u_dut.g_bank[1].g_macro[0].u_ram.u_macro.addr_fault = fault_mask;
      4: force u_dut.g_bank[1].g_macro[1].u_ram.u_macro.addr_fault = fault_mask;
      5: force u_dut.g_bank[1].g_macro[2].u_ram.u_macro.addr_fault = fault_mask;
      6: force u_dut.g_bank[2].g_macro[0].u_ram.u_macro.addr_fault = fault_mask;
      7: force u_dut.g_bank[2].g_macro[1].u_ram.u_macro.addr_fault = fault_mask;
      8: force u_dut.g_bank[2].g_macro[2].u_ram.u_macro.addr_fault = fault_mask;
      9: force u_dut.g_bank[3].g_macro[0].u_ram.u_macro.addr_fault = fault_mask;
      10: force u_dut.g_bank[3].g_macro[1].u_ram.u_macro.addr_fault = fault_mask;
      default: force u_dut.g_bank[3].g_macro[2].u_ram.u_macro.addr_fault = fault_mask;
    endcase
  endtask

  task automatic clear_fault(int macro);
    case (macro)
      0: release u_dut.g_bank[0].g_macro[0].u_ram.u_macro.addr_fault;
      1: release u_dut.g_bank[0].g_macro[1].u_ram.u_macro.addr_fault;
      2: release u_dut.g_bank[0].g_macro[2].u_ram.u_macro.addr_fault;
      3: release u_dut.g_bank[1].g_macro[0].u_ram.u_macro.addr_fault;
      4: release u_dut.g_bank[1].g_macro[1].u_ram.u_macro.addr_fault;
      5: release u_dut.g_bank[1].g_macro[2].u_ram.u_macro.addr_fault;
      6: release u_dut.g_bank[2].g_macro[0].u_ram.u_macro.addr_fault;
      7: release u_dut.g_bank[2].g_macro[1].u_ram.u_macro.addr_fault;
      8: release u_dut.g_bank[2].g_macro[2].u_ram.u_macro.addr_fault;
      9: release u_dut.g_bank[3].g_macro[0].u_ram.u_macro.addr_fault;
      10: release u_dut.g_bank[3].g_macro[1].u_ram.u_macro.addr_fault;
      default: release u_dut.g_bank[3].g_macro[2].u_ram.u_macro.addr_fault;
    endcase
  endtask

  initial begin
    int set;
    int other;
    int bank;
    int part;
    int index;
    int wrong;
    logic [7:0] mask;
    logic [`CHX_SET_W-1:0] expected;
    logic [`CHX_SET_W-1:0] seen;
    logic [`CHX_RAM_W-1:0] first;
    logic [`CHX_RAM_W-1:0] second;

    repeat (3) step();

    // Fill every set, then read all of them back in random order
    for (int s = 0; s < NUM_SETS; s++) begin
      write_set(s, random_word(s));
      step();
    end
    idle();
    for (int n = 0; n < 2 * NUM_SETS; n++) begin
      set = $urandom_range(NUM_SETS - 1);
      read_set(set);
      step();
      idle();
      expect_word($sformatf("fill set %0d", set), model[set]);
    end
    finish_test("fill_and_read");

    // A second write replaces the word, it does not merge with it
    for (int n = 0; n < 64; n++) begin
      set = $urandom_range(NUM_SETS - 1);
      first = random_word(set);
      second = ~first;
      second[`CHX_RAM_M0_SET] = set[`CHX_SET_W-1:0];
      second[`CHX_RAM_M1_SET] = set[`CHX_SET_W-1:0];
      second[`CHX_RAM_M2_SET] = set[`CHX_SET_W-1:0];
      write_set(set, first);
      step();
      write_set(set, second);
      step();
      idle();
      read_set(set);
      step();
      idle();
      expect_word("overwrite", second);
    end
    finish_test("whole_word_write");

    // A row write in one cycle is seen by a read of the same set in the next cycle, and a read
    // of another bank can share the write cycle
    for (int n = 0; n < 64; n++) begin
      set   = $urandom_range(NUM_SETS - 1);
      other = $urandom_range(NUM_SETS - 1);
      if (other[`CHX_BANK_W-1:0] == set[`CHX_BANK_W-1:0]) other ^= 1;
      write_set(set, random_word(set));
      read_set(other);
      step();
      wr_en = 1'b0;
      expect_word("read beside a write", model[other]);
      read_set(set);
      step();
      idle();
      expect_word("read after write", model[set]);
    end
    finish_test("read_after_write");

    // Row-address fault in each macro: the faulty macro returns another row's set index, the
    // other two macros of the bank still return their own
    for (int macro = 0; macro < NUM_BANKS * `CHX_MACROS; macro++) begin
      bank = macro / `CHX_MACROS;
      part = macro % `CHX_MACROS;
      mask = 8'($urandom_range(255, 1));
      set_fault(macro, mask);
      for (int n = 0; n < 16; n++) begin
        index = $urandom_range(255);
        wrong = {22'd0, index[7:0] ^ mask, bank[1:0]};
        set   = {22'd0, index[7:0], bank[1:0]};
        read_set(set);
        step();
        idle();
        for (int m = 0; m < `CHX_MACROS; m++) begin
          expected = set_field(model[(m==part)?wrong : set], m);
          seen = set_field(rd_data, m);
          if (seen !== expected) begin
            errors++;
            $display("FAIL macro %0d part %0d: set field %0d, expected %0d", macro, m, seen,
                     expected);
          end
          if ((m == part) && (seen == set[`CHX_SET_W-1:0])) begin
            errors++;
            $display("FAIL macro %0d: row-address fault gives no set mismatch", macro);
          end
        end
      end
      clear_fault(macro);
      set = $urandom_range(NUM_SETS - 1);
      read_set(set);
      step();
      idle();
      expect_word("after release", model[set]);
      finish_test($sformatf("row_address_fault_bank%0d_macro%0d", bank, part));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tag RAM test failed");
    $finish;
  end

endmodule

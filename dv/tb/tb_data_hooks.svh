// Line-data test hooks of slice k, included inside the g_hook loop of tb_inject.svh. A buffer
// row is handled as its 288 code bits, 48 in each of the six macro words, whose row index bits
// 54:48 are left as they are.

`ifndef CHX_NO_LINE_DATA

`define CHX_DB(B, N) u_dut.g_slice[k].u_slice.u_ram_block.u_data_buf.u_bank``B``_w``N.u_macro
`define CHX_DB_ROW(B, R) \
    {`CHX_DB(B, 5).mem[R][47:0], `CHX_DB(B, 4).mem[R][47:0], `CHX_DB(B, 3).mem[R][47:0], \
     `CHX_DB(B, 2).mem[R][47:0], `CHX_DB(B, 1).mem[R][47:0], `CHX_DB(B, 0).mem[R][47:0]}
`define CHX_DB_PUT(B, R, C) \
    begin \
      `CHX_DB(B, 0).mem[R][47:0] = C[47:0]; \
      `CHX_DB(B, 1).mem[R][47:0] = C[95:48]; \
      `CHX_DB(B, 2).mem[R][47:0] = C[143:96]; \
      `CHX_DB(B, 3).mem[R][47:0] = C[191:144]; \
      `CHX_DB(B, 4).mem[R][47:0] = C[239:192]; \
      `CHX_DB(B, 5).mem[R][47:0] = C[287:240]; \
    end
`define CHX_DB_NOISE(B, R) \
    begin \
      `CHX_DB(B, 0).mem[R] = {$urandom(), $urandom()}; \
      `CHX_DB(B, 1).mem[R] = {$urandom(), $urandom()}; \
      `CHX_DB(B, 2).mem[R] = {$urandom(), $urandom()}; \
      `CHX_DB(B, 3).mem[R] = {$urandom(), $urandom()}; \
      `CHX_DB(B, 4).mem[R] = {$urandom(), $urandom()}; \
      `CHX_DB(B, 5).mem[R] = {$urandom(), $urandom()}; \
    end
`define CHX_DB_FORCE(B, N,
                     M) \
    if (chx_hook::bank != 1 - B && chx_hook::column inside {-1, N}) force `CHX_DB(B, N).row_fault = M;
`define CHX_DB_RELEASE(B, N) release `CHX_DB(B, N).row_fault;
`define CHX_DATA_BUF u_dut.g_slice[k].u_slice.u_ram_block.u_data_buf
`define CHX_W_BUF u_dut.g_slice[k].u_slice.u_lockstep.u_w_buf

localparam int DB_ROWS = 128;
localparam int FIFO_SLOTS = 1 << `CHX_RDF_W;

function automatic logic [`CHX_DCODE_W-1:0] db_code(int bank, int row);
  return bank == 0 ? `CHX_DB_ROW(0, row) : `CHX_DB_ROW(1, row);
endfunction

task automatic db_put(int bank, int row, logic [`CHX_DCODE_W-1:0] code);
  if (bank == 0) `CHX_DB_PUT(0, row, code)
  else `CHX_DB_PUT(1, row, code)
endtask

// Data bits of one word under a byte mask, for finding a known beat
function automatic bit word_matches(logic [`CHX_DCODE_W-1:0] code);
  logic [63:0] data = code[72*chx_hook::word+:64];
  for (int b = 0; b < 8; b++)
  if (chx_hook::byte_mask[b] && data[b*8+:8] !== chx_hook::pattern[b*8+:8]) return 0;
  return 1;
endfunction

function automatic logic [`CHX_DCODE_W-1:0] flip(logic [`CHX_DCODE_W-1:0] code);
  if (chx_hook::bit0 >= 0) code[chx_hook::bit0] = ~code[chx_hook::bit0];
  if (chx_hook::bit1 >= 0) code[chx_hook::bit1] = ~code[chx_hook::bit1];
  return code;
endfunction

function automatic logic [`CHX_DCODE_W-1:0] noise();
  logic [`CHX_DCODE_W-1:0] code;
  for (int i = 0; i < `CHX_DCODE_W; i += 32) code[i+:32] = $urandom();
  return code;
endfunction

task automatic data_hook();
  logic [`CHX_DCODE_W-1:0] code;
  chx_hook::result = -1;
  chx_hook::hits   = 0;
  case (chx_hook::name)
    // buffer rows: find, flip and copy
    "data_db_find":
    for (int row = 0; row < DB_ROWS; row++)
      if (word_matches(db_code(chx_hook::bank, row))) begin
        if (chx_hook::result < 0) chx_hook::result = row;
        chx_hook::hits++;
      end
    "data_db_flip":
    db_put(chx_hook::bank, chx_hook::index, flip(db_code(chx_hook::bank, chx_hook::index)));
    "data_db_copy":
    db_put(chx_hook::bank, chx_hook::value, db_code(chx_hook::bank, chx_hook::index));
    "data_db_fill":
    for (int row = 0; row < DB_ROWS; row++) begin
      `CHX_DB_NOISE(0, row)
      `CHX_DB_NOISE(1, row)
    end

    // Row address XOR mask on the chosen macro column (-1 every column) of the chosen bank (-1
    // both), held until released
    "data_db_row_force": begin
      `CHX_DB_FORCE(0, 0, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(0, 1, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(0, 2, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(0, 3, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(0, 4, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(0, 5, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 0, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 1, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 2, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 3, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 4, chx_hook::value[`CHX_DBL_W-1:0])
      `CHX_DB_FORCE(1, 5, chx_hook::value[`CHX_DBL_W-1:0])
    end
    "data_db_row_release": begin
      `CHX_DB_RELEASE(0, 0)
      `CHX_DB_RELEASE(0, 1)
      `CHX_DB_RELEASE(0, 2)
      `CHX_DB_RELEASE(0, 3)
      `CHX_DB_RELEASE(0, 4)
      `CHX_DB_RELEASE(0, 5)
      `CHX_DB_RELEASE(1, 0)
      `CHX_DB_RELEASE(1, 1)
      `CHX_DB_RELEASE(1, 2)
      `CHX_DB_RELEASE(1, 3)
      `CHX_DB_RELEASE(1, 4)
      `CHX_DB_RELEASE(1, 5)
    end

    // write pipeline: the row address for one cycle, the folded generation for a window
    "data_wr_line": begin
      logic [31:0] hold = 32'(`CHX_DATA_BUF.wr_line_reg);
      force `CHX_DATA_BUF.wr_line_reg = hold ^ chx_hook::value;
      @(posedge clk);
      chx_hook::applied = chx_log::cycle;
      @(negedge clk);
      release `CHX_DATA_BUF.wr_line_reg;
    end
    "data_wr_gen": begin
      force `CHX_DATA_BUF.wr_fold_gen_reg = chx_hook::value[1:0];
      @(posedge clk);
      chx_hook::applied = chx_log::cycle;
      repeat (chx_hook::index) @(negedge clk);
      release `CHX_DATA_BUF.wr_fold_gen_reg;
    end

    // read-data FIFO
    "data_fifo_find":
    for (int slot = 0; slot < FIFO_SLOTS; slot++)
      if (word_matches(`CHX_DATA_BUF.fifo_mem_reg[slot])) begin
        if (chx_hook::result < 0) chx_hook::result = slot;
        chx_hook::hits++;
      end
    "data_fifo_flip":
    `CHX_DATA_BUF.fifo_mem_reg[chx_hook::index] = flip(`CHX_DATA_BUF.fifo_mem_reg[chx_hook::index]);
    "data_fifo_fill":
    for (int slot = 0; slot < FIFO_SLOTS; slot++) `CHX_DATA_BUF.fifo_mem_reg[slot] = noise();
    "data_fifo_ptr": begin
      logic [31:0] hold = 32'(`CHX_DATA_BUF.fifo_push_ptr_copy_reg);
      force `CHX_DATA_BUF.fifo_push_ptr_copy_reg = ~hold;
      @(posedge clk);
      chx_hook::applied = chx_log::cycle;
      @(negedge clk);
      release `CHX_DATA_BUF.fifo_push_ptr_copy_reg;
    end

    // W port buffer
    "data_w_find":
    for (int entry = 0; entry < $size(`CHX_W_BUF.code_reg); entry++)
      if (word_matches(`CHX_W_BUF.code_reg[entry])) begin
        if (chx_hook::result < 0) chx_hook::result = entry;
        chx_hook::hits++;
      end
    "data_w_flip":
    `CHX_W_BUF.code_reg[chx_hook::index] = flip(`CHX_W_BUF.code_reg[chx_hook::index]);
    "data_w_fill":
    for (int entry = 0; entry < $size(`CHX_W_BUF.code_reg); entry++)
      `CHX_W_BUF.code_reg[entry] = noise();

    default: chx_log::error($sformatf("no line-data test hook named %s", chx_hook::name));
  endcase
  if (chx_hook::applied == 0) begin
    @(posedge clk);
    chx_hook::applied = chx_log::cycle;
  end
endtask

`undef CHX_DB
`undef CHX_DB_ROW
`undef CHX_DB_PUT
`undef CHX_DB_NOISE
`undef CHX_DB_FORCE
`undef CHX_DB_RELEASE
`undef CHX_DATA_BUF
`undef CHX_W_BUF

`else

// The design under test has no line-data buffer, so every line-data hook fails its test
task automatic data_hook();
  chx_log::error($sformatf("line-data hook %s needs the line-data buffer", chx_hook::name));
  @(posedge clk);
  chx_hook::applied = chx_log::cycle;
endtask

`endif

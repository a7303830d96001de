// Tag-array codec of one core: decode and check in stage E, pending-row bypass in stage M and
// encoding of the row write decided in stage D.
//
// A row write reaches the RAM three cycles after its decision, so we keep the rows decided in the
// last six cycles and stage M takes the youngest one of its own set in place of the RAM row. A
// merged row is known good and drops the error flags of the RAM row it replaces. A set-index
// mismatch in any of the three macro words makes every way of the row uncorrectable.

`include "chx_defines.vh"

module chx_tag_array #(
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // stage A and E
    input wire [`CHX_RAM_W-1:0] ram_rd_data,
    input wire [     SET_W-1:0] e_set,

    // stage M
    input  wire [              SET_W-1:0] m_set,
    output reg  [NUM_WAYS*`CHX_DIR_W-1:0] m_entries,
    output reg  [           NUM_WAYS-1:0] m_ue_ways,
    output reg  [        `CHX_PLRU_W-1:0] m_plru,
    output reg                            m_merged,
    output wire                           m_ce,
    output wire                           m_ue,
    output wire                           m_index_err,
    output wire [              WAY_W-1:0] m_err_way,
    output wire [         `CHX_ECC_W-1:0] m_syndrome,
    output wire [              WAY_W-1:0] m_ce_way,
    output wire [         `CHX_ECC_W-1:0] m_ce_syndrome,
    output wire [                WAY_W:0] m_ce_count,
    output wire [                WAY_W:0] m_ue_count,

    // row write from stage D
    input  wire                           wr_valid,
    input  wire [              SET_W-1:0] wr_set,
    input  wire [NUM_WAYS*`CHX_DIR_W-1:0] wr_entries,
    input  wire [        `CHX_PLRU_W-1:0] wr_plru,
    output wire                           ram_wr_en,
    output wire [        `CHX_BANK_W-1:0] ram_wr_bank,
    output wire [       `CHX_INDEX_W-1:0] ram_wr_index,
    output wire [         `CHX_RAM_W-1:0] ram_wr_data
);

  localparam DEPTH = `CHX_PENDING_ROWS;
  localparam ENTRIES_W = NUM_WAYS * `CHX_DIR_W;
  localparam SPARE_W = `CHX_RAM_W - `CHX_ROW_W - `CHX_MACROS * `CHX_SET_W;

  // stage A register
  // The spare bits of the third macro are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`CHX_RAM_W-1:0] word_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CHX_ROW_W-1:0] rd_row;
  wire [`CHX_SET_W-1:0] e_set_full;

  always @(posedge clk) begin
    word_reg <= ram_rd_data;
  end

  assign rd_row = {word_reg[`CHX_RAM_M2_ROW], word_reg[`CHX_RAM_M1_ROW], word_reg[`CHX_RAM_M0_ROW]};
  generate
    if (SET_W < `CHX_SET_W) begin : g_e_set_pad
      assign e_set_full = {{(`CHX_SET_W - SET_W) {1'b0}}, e_set};
    end else begin : g_e_set_full
      assign e_set_full = e_set;
    end
  endgenerate

  // stage E decoders
  wire [          ENTRIES_W-1:0] e_entries;
  wire [NUM_WAYS*`CHX_ECC_W-1:0] e_syndromes;
  wire [           NUM_WAYS-1:0] e_ce_ways;
  wire [           NUM_WAYS-1:0] e_bad_ways;

  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_dec
      chx_ecc_dec u_dec (
          .codeword     (rd_row[way*`CHX_CW_W+:`CHX_CW_W]),
          .data         (e_entries[way*`CHX_DIR_W+:`CHX_DIR_W]),
          .syndrome     (e_syndromes[way*`CHX_ECC_W+:`CHX_ECC_W]),
          .corrected    (e_ce_ways[way]),
          .uncorrectable(e_bad_ways[way])
      );
    end
  endgenerate

  // set-index and PLRU parity checks
  wire                e_index_err;
  wire                e_plru_err;
  wire [NUM_WAYS-1:0] e_ue_ways;

  assign e_index_err = (word_reg[`CHX_RAM_M0_SET] != e_set_full)
                     | (word_reg[`CHX_RAM_M1_SET] != e_set_full)
                     | (word_reg[`CHX_RAM_M2_SET] != e_set_full);
  assign e_plru_err = ^rd_row[`CHX_ROW_PLRU_PAR:`CHX_ROW_PLRU_PAR-`CHX_PLRU_W];
  assign e_ue_ways = e_bad_ways | {NUM_WAYS{e_index_err}};

  // event way and syndrome, lowest uncorrectable way ahead of lowest corrected way
  reg     [     WAY_W-1:0] e_err_way;
  reg     [`CHX_ECC_W-1:0] e_syndrome;
  reg                      e_found;
  integer                  scan;

  always @* begin
    e_err_way  = {WAY_W{1'b0}};
    e_syndrome = {`CHX_ECC_W{1'b0}};
    e_found    = 1'b0;
    for (scan = 0; scan < NUM_WAYS; scan = scan + 1) begin
      if (!e_found && e_bad_ways[scan]) begin
        e_found    = 1'b1;
        e_err_way  = scan[WAY_W-1:0];
        e_syndrome = e_syndromes[scan*`CHX_ECC_W+:`CHX_ECC_W];
      end
    end
    for (scan = 0; scan < NUM_WAYS; scan = scan + 1) begin
      if (!e_found && e_ce_ways[scan]) begin
        e_found    = 1'b1;
        e_err_way  = scan[WAY_W-1:0];
        e_syndrome = e_syndromes[scan*`CHX_ECC_W+:`CHX_ECC_W];
      end
    end
  end

  // Corrected and uncorrectable entries of the row, and the lowest corrected way. A row-address
  // mismatch counts as one uncorrectable event and no corrected one, because the decoders then
  // judge words of another row.
  reg     [       WAY_W:0] e_ce_count;
  reg     [       WAY_W:0] e_ue_count;
  reg     [     WAY_W-1:0] e_ce_way;
  reg     [`CHX_ECC_W-1:0] e_ce_syndrome;
  reg                      e_ce_found;
  integer                  way_scan;

  always @* begin
    e_ce_count    = {(WAY_W + 1) {1'b0}};
    e_ue_count    = {(WAY_W + 1) {1'b0}};
    e_ce_way      = {WAY_W{1'b0}};
    e_ce_syndrome = {`CHX_ECC_W{1'b0}};
    e_ce_found    = 1'b0;
    for (way_scan = 0; way_scan < NUM_WAYS; way_scan = way_scan + 1) begin
      e_ce_count = e_ce_count + {{WAY_W{1'b0}}, e_ce_ways[way_scan]};
      e_ue_count = e_ue_count + {{WAY_W{1'b0}}, e_bad_ways[way_scan]};
      if (!e_ce_found && e_ce_ways[way_scan]) begin
        e_ce_found    = 1'b1;
        e_ce_way      = way_scan[WAY_W-1:0];
        e_ce_syndrome = e_syndromes[way_scan*`CHX_ECC_W+:`CHX_ECC_W];
      end
    end
    if (e_index_err) begin
      e_ce_count = {(WAY_W + 1) {1'b0}};
      e_ue_count = {{WAY_W{1'b0}}, 1'b1};
    end
  end

  // stage E register
  reg [  ENTRIES_W-1:0] row_entries_reg;
  reg [   NUM_WAYS-1:0] row_ue_ways_reg;
  reg [`CHX_PLRU_W-1:0] row_plru_reg;
  reg                   row_ce_reg;
  reg                   row_index_err_reg;
  reg [      WAY_W-1:0] row_err_way_reg;
  reg [ `CHX_ECC_W-1:0] row_syndrome_reg;
  reg [      WAY_W-1:0] row_ce_way_reg;
  reg [ `CHX_ECC_W-1:0] row_ce_syndrome_reg;
  reg [        WAY_W:0] row_ce_count_reg;
  reg [        WAY_W:0] row_ue_count_reg;

  // The PLRU bits are only a hint, so a parity error restarts them from zero.
  always @(posedge clk) begin
    row_entries_reg     <= e_entries;
    row_ue_ways_reg     <= e_ue_ways;
    row_plru_reg        <= e_plru_err ? {`CHX_PLRU_W{1'b0}} : rd_row[`CHX_ROW_PLRU];
    row_ce_reg          <= (|e_ce_ways) & ~e_index_err;
    row_index_err_reg   <= e_index_err;
    row_err_way_reg     <= e_err_way;
    row_syndrome_reg    <= e_syndrome;
    row_ce_way_reg      <= e_ce_way;
    row_ce_syndrome_reg <= e_ce_syndrome;
    row_ce_count_reg    <= e_ce_count;
    row_ue_count_reg    <= e_ue_count;
  end

  // pending rows, index 0 youngest
  reg     [      DEPTH-1:0] pend_valid_reg;
  reg     [      SET_W-1:0] pend_set_reg    [0:DEPTH-1];
  reg     [  ENTRIES_W-1:0] pend_entries_reg[0:DEPTH-1];
  reg     [`CHX_PLRU_W-1:0] pend_plru_reg   [0:DEPTH-1];
  integer                   slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= {DEPTH{1'b0}};
    end else begin
      pend_valid_reg <= {pend_valid_reg[DEPTH-2:0], wr_valid};
    end
  end

  always @(posedge clk) begin
    pend_set_reg[0]     <= wr_set;
    pend_entries_reg[0] <= wr_entries;
    pend_plru_reg[0]    <= wr_plru;
    for (slot = 1; slot < DEPTH; slot = slot + 1) begin
      pend_set_reg[slot]     <= pend_set_reg[slot-1];
      pend_entries_reg[slot] <= pend_entries_reg[slot-1];
      pend_plru_reg[slot]    <= pend_plru_reg[slot-1];
    end
  end

  // stage M merge
  always @* begin
    m_entries = row_entries_reg;
    m_ue_ways = row_ue_ways_reg;
    m_plru    = row_plru_reg;
    m_merged  = 1'b0;
    for (slot = DEPTH - 1; slot >= 0; slot = slot - 1) begin
      if (pend_valid_reg[slot] && pend_set_reg[slot] == m_set) begin
        m_entries = pend_entries_reg[slot];
        m_ue_ways = {NUM_WAYS{1'b0}};
        m_plru    = pend_plru_reg[slot];
        m_merged  = 1'b1;
      end
    end
  end

  assign m_ce          = row_ce_reg & ~m_merged;
  assign m_ue          = (|row_ue_ways_reg) & ~m_merged;
  assign m_index_err   = row_index_err_reg & ~m_merged;
  assign m_err_way     = row_err_way_reg;
  assign m_syndrome    = row_syndrome_reg;
  assign m_ce_way      = row_ce_way_reg;
  assign m_ce_syndrome = row_ce_syndrome_reg;
  assign m_ce_count    = m_merged ? {(WAY_W + 1) {1'b0}} : row_ce_count_reg;
  assign m_ue_count    = m_merged ? {(WAY_W + 1) {1'b0}} : row_ue_count_reg;

  // row write encoders
  wire [NUM_WAYS*`CHX_CW_W-1:0] wr_codewords;
  wire [        `CHX_ROW_W-1:0] wr_row;
  wire [        `CHX_SET_W-1:0] wr_set_full;

  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_enc
      assign wr_codewords[way*`CHX_CW_W+:`CHX_DIR_W] = wr_entries[way*`CHX_DIR_W+:`CHX_DIR_W];
      chx_ecc_enc u_enc (
          .data (wr_entries[way*`CHX_DIR_W+:`CHX_DIR_W]),
          .check(wr_codewords[way*`CHX_CW_W+`CHX_DIR_W+:`CHX_ECC_W])
      );
    end
  endgenerate

  assign wr_row = {^wr_plru, wr_plru, wr_codewords};
  generate
    if (SET_W < `CHX_SET_W) begin : g_wr_set_pad
      assign wr_set_full = {{(`CHX_SET_W - SET_W) {1'b0}}, wr_set};
    end else begin : g_wr_set_full
      assign wr_set_full = wr_set;
    end
  endgenerate

  // row write register
  reg                  wr_en_reg;
  reg [`CHX_SET_W-1:0] wr_set_reg;
  reg [`CHX_RAM_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg <= wr_valid;
    end
  end

  always @(posedge clk) begin
    wr_set_reg <= wr_set_full;
    wr_data_reg <= {
      {SPARE_W{1'b0}},
      wr_set_full,
      wr_row[`CHX_ROW_M2],
      wr_set_full,
      wr_row[`CHX_ROW_M1],
      wr_set_full,
      wr_row[`CHX_ROW_M0]
    };
  end

  assign ram_wr_en    = wr_en_reg;
  assign ram_wr_bank  = wr_set_reg[`CHX_BANK_W-1:0];
  assign ram_wr_index = wr_set_reg[`CHX_SET_W-1:`CHX_BANK_W];
  assign ram_wr_data  = wr_data_reg;

endmodule

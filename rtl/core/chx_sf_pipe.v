// Snoop-filter pipeline of one core, stages A to D of every pass.
//
// A pass issued in cycle 0 finds its RAM row registered in A, decoded and corrected in E, merged
// with the pending rows, matched and looked up in the quarantine table in M, and decided in D in
// cycle 4. Nothing stalls, so the decision and the row write leave at a fixed cycle whether or not
// the row needed correction. A scrub pass only rewrites its row with the corrected entries.

`include "chx_defines.vh"

// NUM_TRK and NUM_SETS are unused here but kept so every core unit takes the same sizes.
/* verilator lint_off UNUSEDPARAM */
module chx_sf_pipe #(
    parameter SLICE_ID = 0,
    parameter NUM_TRK  = `CHX_NUM_TRK,
    parameter TRK_W    = 6,
    parameter NUM_SETS = `CHX_NUM_SETS,
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // pass from stage I
    input wire                   iss_valid,
    input wire [`CHX_PASS_W-1:0] iss_kind,
    input wire [      TRK_W-1:0] iss_trk,
    input wire [ `CHX_REQ_W-1:0] iss_req,

    // tag RAM
    input  wire [  `CHX_RAM_W-1:0] ram_rd_data,
    output wire                    ram_wr_en,
    output wire [ `CHX_BANK_W-1:0] ram_wr_bank,
    output wire [`CHX_INDEX_W-1:0] ram_wr_index,
    output wire [  `CHX_RAM_W-1:0] ram_wr_data,

    // stage D lookups
    output wire                   d_look_valid,
    output wire [      TRK_W-1:0] d_look_trk,
    output wire [`CHX_LINE_W-1:0] d_look_line,
    output wire [      SET_W-1:0] d_look_set,
    input  wire                   cam_chain,
    input  wire [      TRK_W-1:0] cam_tail,
    input  wire [   NUM_WAYS-1:0] busy_ways,
    input  wire                   ev_avail,
    input  wire [      TRK_W-1:0] ev_idx,
    input  wire                   wbq_hit,
    input  wire [ `CHX_WBQ_W-1:0] wbq_idx,
    input  wire                   rdq_hit,
    input  wire [ `CHX_RDQ_W-1:0] rdq_idx,
    input  wire                   excl_hold,

    // stage D decision
    output wire                   d_valid,
    output wire [      TRK_W-1:0] d_trk,
    output wire [ `CHX_ACT_W-1:0] d_action,
    output wire [      TRK_W-1:0] d_tail,
    output wire [ `CHX_WBQ_W-1:0] d_wbq,
    output wire [ `CHX_RDQ_W-1:0] d_rdq,
    output wire [      SET_W-1:0] d_set,
    output wire [      WAY_W-1:0] d_way,
    output wire                   d_way_valid,
    output wire [`CHX_PLAN_W-1:0] d_plan,
    output wire                   d_ev_valid,
    output wire [      TRK_W-1:0] d_ev_trk,
    output wire [`CHX_LINE_W-1:0] d_ev_line,
    output wire [`CHX_PRES_W-1:0] d_ev_tgt,
    output wire                   d_snp_valid,
    output wire [ `CHX_SNP_W-1:0] d_snp_flit,
    output wire                   d_ar_valid,
    output wire [      TRK_W-1:0] d_ar_trk,
    output wire [  `CHX_MV_W-1:0] d_ar_rec,
    output wire                   d_park,
    output wire                   m_rd_unneeded,

    // set rebuild
    input  wire                   reb_idle,
    input  wire                   reb_ready,
    input  wire                   reb_end,
    output wire                   reb_start,
    output wire [`CHX_LINE_W-1:0] reb_start_line,
    output wire [      SET_W-1:0] reb_set,
    output wire                   reb_clear,

    // tag error events
    output wire                  ev_ecc_ce_valid,
    output wire                  ev_ecc_ue_valid,
    output wire [     SET_W-1:0] ev_ecc_set,
    output wire [     WAY_W-1:0] ev_ecc_way,
    output wire [`CHX_ECC_W-1:0] ev_ecc_syndrome,
    output wire                  ev_ecc_index_err,
    output wire [     WAY_W-1:0] ev_ecc_ce_way,
    output wire [`CHX_ECC_W-1:0] ev_ecc_ce_syndrome,
    output wire [       WAY_W:0] ev_ecc_ce_count,
    output wire [       WAY_W:0] ev_ecc_ue_count,

    // quarantine table
    output wire [      `CHX_QUAR_DEPTH-1:0] quar_valid,
    output wire [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    output wire [      `CHX_QUAR_DEPTH-1:0] quar_rebuild,
    output wire                             ev_quar_overflow
);
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam TAG_LSB = `CHX_LINE_W - `CHX_TAG_W;
  localparam ADDR_LSB = `CHX_REQ_EXCL - `CHX_LINE_W;
  localparam ENTRIES_W = NUM_WAYS * `CHX_DIR_W;

  // pass registers, stages A to D
  reg                   a_valid_reg;
  reg [`CHX_PASS_W-1:0] a_kind_reg;
  reg [      TRK_W-1:0] a_trk_reg;
  reg [ `CHX_REQ_W-1:0] a_req_reg;
  reg                   e_valid_reg;
  reg [`CHX_PASS_W-1:0] e_kind_reg;
  reg [      TRK_W-1:0] e_trk_reg;
  reg [ `CHX_REQ_W-1:0] e_req_reg;
  reg                   m_valid_reg;
  reg [`CHX_PASS_W-1:0] m_kind_reg;
  reg [      TRK_W-1:0] m_trk_reg;
  reg [ `CHX_REQ_W-1:0] m_req_reg;
  reg                   d_valid_reg;
  reg [`CHX_PASS_W-1:0] d_kind_reg;
  reg [      TRK_W-1:0] d_trk_reg;
  reg [ `CHX_REQ_W-1:0] d_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      m_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= iss_valid;
      e_valid_reg <= a_valid_reg;
      m_valid_reg <= e_valid_reg;
      d_valid_reg <= m_valid_reg;
    end
  end

  always @(posedge clk) begin
    a_kind_reg <= iss_kind;
    a_trk_reg  <= iss_trk;
    a_req_reg  <= iss_req;
    e_kind_reg <= a_kind_reg;
    e_trk_reg  <= a_trk_reg;
    e_req_reg  <= a_req_reg;
    m_kind_reg <= e_kind_reg;
    m_trk_reg  <= e_trk_reg;
    m_req_reg  <= e_req_reg;
    d_kind_reg <= m_kind_reg;
    d_trk_reg  <= m_trk_reg;
    d_req_reg  <= m_req_reg;
  end

  wire [      SET_W-1:0] e_set = e_req_reg[ADDR_LSB+SET_LSB+:SET_W];
  wire [      SET_W-1:0] m_set = m_req_reg[ADDR_LSB+SET_LSB+:SET_W];
  wire [ `CHX_TAG_W-1:0] m_tag = m_req_reg[ADDR_LSB+TAG_LSB+:`CHX_TAG_W];
  wire [`CHX_LINE_W-1:0] d_line = d_req_reg[`CHX_REQ_ADDR];

  // codec and pending rows
  wire [  ENTRIES_W-1:0] m_entries;
  wire [   NUM_WAYS-1:0] m_ue_ways;
  wire [`CHX_PLRU_W-1:0] m_plru;
  // A merged row is visible to the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   m_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   m_ce;
  wire                   m_ue;
  wire                   m_index_err;
  wire [      WAY_W-1:0] m_err_way;
  wire [ `CHX_ECC_W-1:0] m_syndrome;
  wire [      WAY_W-1:0] m_ce_way;
  wire [ `CHX_ECC_W-1:0] m_ce_syndrome;
  wire [        WAY_W:0] m_ce_count;
  wire [        WAY_W:0] m_ue_count;
  wire                   wr_valid;
  wire [  ENTRIES_W-1:0] wr_entries;
  wire [`CHX_PLRU_W-1:0] wr_plru;

  chx_tag_array #(
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_tag_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .ram_rd_data  (ram_rd_data),
      .e_set        (e_set),
      .m_set        (m_set),
      .m_entries    (m_entries),
      .m_ue_ways    (m_ue_ways),
      .m_plru       (m_plru),
      .m_merged     (m_merged),
      .m_ce         (m_ce),
      .m_ue         (m_ue),
      .m_index_err  (m_index_err),
      .m_err_way    (m_err_way),
      .m_syndrome   (m_syndrome),
      .m_ce_way     (m_ce_way),
      .m_ce_syndrome(m_ce_syndrome),
      .m_ce_count   (m_ce_count),
      .m_ue_count   (m_ue_count),
      .wr_valid     (wr_valid),
      .wr_set       (d_set),
      .wr_entries   (wr_entries),
      .wr_plru      (wr_plru),
      .ram_wr_en    (ram_wr_en),
      .ram_wr_bank  (ram_wr_bank),
      .ram_wr_index (ram_wr_index),
      .ram_wr_data  (ram_wr_data)
  );

  // stage M tag match
  reg     [NUM_WAYS-1:0] m_match;
  reg                    m_hit;
  reg     [   WAY_W-1:0] m_hit_way;
  integer                way;

  always @* begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      m_match[way] = ~m_ue_ways[way]
                   & (m_entries[way*`CHX_DIR_W+`CHX_DIR_W-2+:`CHX_DIR_ST_W] != `CHX_DIR_INVALID)
                   & (m_entries[way*`CHX_DIR_W+:`CHX_TAG_W] == m_tag);
    end
    m_hit     = |m_match;
    m_hit_way = {WAY_W{1'b0}};
    for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
      if (m_match[way]) m_hit_way = way[WAY_W-1:0];
    end
  end

  // A pass that hits a line held by another agent never sends a first read, and neither does a
  // CleanUnique whose requester still holds the line. Stage D decides on the same row, so the
  // read reservation of such a pass can go back before the pass enters D.
  localparam [`CHX_AGENT_W-1:0] LAST_CLUSTER = `CHX_NUM_CLUSTERS - 1;
  wire [`CHX_AGENT_W-1:0] m_srcid = m_req_reg[`CHX_REQ_SRCID];
  wire [`CHX_PRES_W-1:0] m_req_bit = (m_srcid <= LAST_CLUSTER) ?
      ({{(`CHX_PRES_W - 1) {1'b0}}, 1'b1} << m_srcid[`CHX_OWNER_W-1:0]) : {`CHX_PRES_W{1'b0}};
  wire m_clean_unique = (m_req_reg[`CHX_REQ_OPCODE] == `CHX_OP_CLEAN_UNIQUE);
  reg m_others;
  reg m_present;

  always @* begin
    m_others  = 1'b0;
    m_present = 1'b0;
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      m_others = m_others
               | (m_match[way] & |(m_entries[way*`CHX_DIR_W+`CHX_TAG_W+:`CHX_PRES_W] & ~m_req_bit));
      m_present = m_present
                | (m_match[way] & |(m_entries[way*`CHX_DIR_W+`CHX_TAG_W+:`CHX_PRES_W] & m_req_bit));
    end
  end

  assign m_rd_unneeded = m_valid_reg & (m_others | (m_clean_unique & m_present));

  // stage M quarantine lookup, insert from stage D
  wire m_quar_hit;
  reg d_quar_reg;
  wire quar_insert;
  wire reb_active;
  wire [SET_W-1:0] reb_start_set;

  chx_sf_quar #(
      .SET_W(SET_W),
      .DEPTH(`CHX_QUAR_DEPTH)
  ) u_quar (
      .clk             (clk),
      .rst_n           (rst_n),
      .look_set        (m_set),
      .look_hit        (m_quar_hit),
      .ins_valid       (quar_insert),
      .ins_set         (d_set),
      .reb_idle        (reb_idle),
      .reb_end         (reb_end),
      .reb_start       (reb_start),
      .reb_start_set   (reb_start_set),
      .reb_active      (reb_active),
      .reb_set         (reb_set),
      .quar_valid      (quar_valid),
      .quar_set        (quar_set),
      .quar_rebuild    (quar_rebuild),
      .ev_quar_overflow(ev_quar_overflow)
  );

  // stage M register
  reg [  ENTRIES_W-1:0] d_entries_reg;
  reg [   NUM_WAYS-1:0] d_ue_ways_reg;
  reg [`CHX_PLRU_W-1:0] d_plru_reg;
  reg                   d_hit_reg;
  reg [      WAY_W-1:0] d_hit_way_reg;

  always @(posedge clk) begin
    d_entries_reg <= m_entries;
    d_ue_ways_reg <= m_ue_ways;
    d_plru_reg    <= m_plru;
    d_hit_reg     <= m_hit;
    d_hit_way_reg <= m_hit_way;
    d_quar_reg    <= m_quar_hit;
  end

  assign reb_start_line = {
    {(`CHX_LINE_W - SET_LSB - SET_W) {1'b0}}, reb_start_set, SLICE_ID[SET_LSB-1:0]
  };

  // A sweep pass reads rows that are not yet initialized, so it never quarantines.
  assign quar_insert = d_valid_reg & (d_kind_reg != `CHX_PASS_SWEEP) & (|d_ue_ways_reg)
                     & ~d_quar_reg;

  // tag error events, none for sweep passes because the RAM holds garbage until swept
  wire                  m_report = m_valid_reg & (m_kind_reg != `CHX_PASS_SWEEP);
  reg                   ev_ce_reg;
  reg                   ev_ue_reg;
  reg                   ev_index_err_reg;
  reg  [     SET_W-1:0] ev_set_reg;
  reg  [     WAY_W-1:0] ev_way_reg;
  reg  [`CHX_ECC_W-1:0] ev_syndrome_reg;
  reg  [     WAY_W-1:0] ev_ce_way_reg;
  reg  [`CHX_ECC_W-1:0] ev_ce_syndrome_reg;
  reg  [       WAY_W:0] ev_ce_count_reg;
  reg  [       WAY_W:0] ev_ue_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_ce_reg        <= 1'b0;
      ev_ue_reg        <= 1'b0;
      ev_index_err_reg <= 1'b0;
    end else begin
      ev_ce_reg        <= m_report & m_ce;
      ev_ue_reg        <= m_report & m_ue;
      ev_index_err_reg <= m_report & m_index_err;
    end
  end

  always @(posedge clk) begin
    ev_set_reg         <= m_set;
    ev_way_reg         <= m_err_way;
    ev_syndrome_reg    <= m_syndrome;
    ev_ce_way_reg      <= m_ce_way;
    ev_ce_syndrome_reg <= m_ce_syndrome;
    ev_ce_count_reg    <= m_ce_count;
    ev_ue_count_reg    <= m_ue_count;
  end

  assign ev_ecc_ce_valid    = ev_ce_reg;
  assign ev_ecc_ue_valid    = ev_ue_reg;
  assign ev_ecc_index_err   = ev_index_err_reg;
  assign ev_ecc_set         = ev_set_reg;
  assign ev_ecc_way         = ev_way_reg;
  assign ev_ecc_syndrome    = ev_syndrome_reg;
  assign ev_ecc_ce_way      = ev_ce_way_reg;
  assign ev_ecc_ce_syndrome = ev_ce_syndrome_reg;
  assign ev_ecc_ce_count    = ev_ce_count_reg;
  assign ev_ecc_ue_count    = ev_ue_count_reg;

  // stage D
  // The broadcast flag is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire broadcast;
  /* verilator lint_on UNUSEDSIGNAL */

  chx_sf_decide #(
      .SLICE_ID(SLICE_ID),
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_decide (
      .pass_valid (d_valid_reg),
      .pass_kind  (d_kind_reg),
      .pass_trk   (d_trk_reg),
      .pass_req   (d_req_reg),
      .entries    (d_entries_reg),
      .ue_ways    (d_ue_ways_reg),
      .plru       (d_plru_reg),
      .hit        (d_hit_reg),
      .hit_way    (d_hit_way_reg),
      .quar_hit   (d_quar_reg),
      .reb_active (reb_active),
      .reb_set    (reb_set),
      .reb_ready  (reb_ready),
      .cam_chain  (cam_chain),
      .cam_tail   (cam_tail),
      .busy_ways  (busy_ways),
      .ev_avail   (ev_avail),
      .ev_idx     (ev_idx),
      .wbq_hit    (wbq_hit),
      .wbq_idx    (wbq_idx),
      .rdq_hit    (rdq_hit),
      .rdq_idx    (rdq_idx),
      .excl_hold  (excl_hold),
      .d_valid    (d_valid),
      .d_trk      (d_trk),
      .d_action   (d_action),
      .d_tail     (d_tail),
      .d_wbq      (d_wbq),
      .d_rdq      (d_rdq),
      .d_set      (d_set),
      .d_way      (d_way),
      .d_way_valid(d_way_valid),
      .d_plan     (d_plan),
      .d_ev_valid (d_ev_valid),
      .d_ev_trk   (d_ev_trk),
      .d_ev_line  (d_ev_line),
      .d_ev_tgt   (d_ev_tgt),
      .d_snp_valid(d_snp_valid),
      .d_snp_flit (d_snp_flit),
      .d_ar_valid (d_ar_valid),
      .d_ar_trk   (d_ar_trk),
      .d_ar_rec   (d_ar_rec),
      .broadcast  (broadcast),
      .d_park     (d_park),
      .reb_clear  (reb_clear),
      .wr_entries (wr_entries),
      .wr_plru    (wr_plru)
  );

  assign wr_valid = d_valid_reg;

  assign d_look_valid = d_valid_reg
                      & ((d_kind_reg == `CHX_PASS_NEW) | (d_kind_reg == `CHX_PASS_REPLAY));
  assign d_look_trk = d_trk_reg;
  assign d_look_line = d_line;
  assign d_look_set = d_line[SET_LSB+:SET_W];

endmodule

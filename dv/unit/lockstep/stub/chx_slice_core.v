// Stand-in for the slice core in the shell's unit tests. Deterministic, so both copies agree.
//
// Every input folds into a 64-bit state each cycle, and the outputs are registered functions of
// it. A request flit issues a tag-RAM read in its arrival cycle and writes a row built from the
// flit five cycles later, and after reset the stub writes every set once before core_ready.
// Marked requests fill a quarantine table. Line-data commands follow the rules the shell relies on:
// s_dat beats are stored in order, W beats read them back in the same order, and every m_dat beat
// is a CompData that names the oldest read-data FIFO entry, which leaves the ring in order.

`include "chx_defines.vh"

/* verilator lint_off UNUSEDPARAM */
// The stub keeps the core's parameter list but uses only the full sizes.
module chx_slice_core #(
    parameter SLICE_ID   = 0,
    parameter NUM_TRK    = `CHX_NUM_TRK,
    parameter TRK_W      = 6,
    parameter NUM_SETS   = `CHX_NUM_SETS,
    parameter SET_W      = `CHX_SET_W,
    parameter NUM_WAYS   = `CHX_NUM_WAYS,
    parameter WAY_W      = 4,
    parameter REQ_DEPTH  = `CHX_REQ_DEPTH,
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS,
    parameter RDQ_DEPTH  = `CHX_RDQ_DEPTH,
    parameter RDQ_W      = `CHX_RDQ_W
) (
    input wire clk,
    input wire rst_n,

    // requester inbound
    input  wire                    s_req_valid,
    input  wire [  `CHX_REQ_W-1:0] s_req_flit,
    output wire                    s_req_crd,
    input  wire [             1:0] s_rsp_valid,
    input  wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    output wire [             1:0] s_rsp_crd,
    input  wire                    s_dat_valid,
    input  wire [ `CHX_DATH_W-1:0] s_dat_flit,
    output wire                    s_dat_crd,

    // requester outbound
    output wire                   m_snp_valid,
    output wire [ `CHX_SNP_W-1:0] m_snp_flit,
    input  wire                   m_snp_crd,
    output wire                   m_rsp_valid,
    output wire [ `CHX_RSP_W-1:0] m_rsp_flit,
    input  wire                   m_rsp_crd,
    output wire                   m_dat_valid,
    output wire [`CHX_DATH_W-1:0] m_dat_flit,
    output wire [ `CHX_RDF_W+1:0] m_dat_slot,
    output wire [`CHX_LINE_W-1:0] m_dat_addr,
    input  wire                   m_dat_crd,

    // AXI requests into the shell's port buffers, seen as credits
    output wire                   ar_valid,
    output wire [`CHX_ARID_W-1:0] ar_id,
    output wire [`CHX_LINE_W-1:0] ar_line,
    input  wire                   ar_crd,
    output wire                   aw_valid,
    output wire [`CHX_AWID_W-1:0] aw_id,
    output wire [`CHX_LINE_W-1:0] aw_line,
    input  wire                   aw_crd,
    output wire                   w_valid,
    output wire [ `CHX_DBL_W-1:0] w_line,
    output wire                   w_beat,
    output wire [            1:0] w_gen,
    output wire [  `CHX_BE_W-1:0] w_strb,
    output wire                   w_last,
    output wire [`CHX_LINE_W-1:0] w_addr,
    input  wire                   w_crd,

    // line-data buffer writes
    output wire                     dbw_valid,
    output wire [   `CHX_DBL_W-1:0] dbw_line,
    output wire                     dbw_beat,
    output wire [              1:0] dbw_gen,
    output wire [    `CHX_BE_W-1:0] dbw_take,
    output wire [`CHX_DB_WORDS-1:0] dbw_merge,
    output wire [  `CHX_LINE_W-1:0] dbw_addr,

    // AXI responses as handshake events at the port
    output wire                   rready,
    input  wire                   r_event,
    input  wire [`CHX_ARID_W-1:0] r_id,
    input  wire [            1:0] r_resp,
    input  wire                   r_last,
    output wire                   bready,
    input  wire                   b_event,
    input  wire [`CHX_AWID_W-1:0] b_id,
    input  wire [            1:0] b_resp,

    // tag RAM
    output wire                    ram_rd_en,
    output wire [ `CHX_BANK_W-1:0] ram_rd_bank,
    output wire [`CHX_INDEX_W-1:0] ram_rd_index,
    input  wire [  `CHX_RAM_W-1:0] ram_rd_data,
    output wire                    ram_wr_en,
    output wire [ `CHX_BANK_W-1:0] ram_wr_bank,
    output wire [`CHX_INDEX_W-1:0] ram_wr_index,
    output wire [  `CHX_RAM_W-1:0] ram_wr_data,

    // configuration
    input wire        cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval,

    // events for the ledger, logs and counters
    output wire                    acc_valid,
    output wire [       TRK_W-1:0] acc_trk,
    output wire [`CHX_AGENT_W-1:0] acc_agent,
    output wire [`CHX_TXNID_W-1:0] acc_txnid,
    output wire                    rel_valid,
    output wire [       TRK_W-1:0] rel_trk,
    output wire                    ev_move_valid,
    output wire [       TRK_W-1:0] ev_move_trk,
    output wire [       RDQ_W-1:0] ev_move_rdq,
    output wire [`CHX_AGENT_W-1:0] ev_move_agent,
    output wire [`CHX_TXNID_W-1:0] ev_move_txnid,
    output wire                    ev_move_ack,
    output wire                    rdq_rel_valid,
    output wire [       RDQ_W-1:0] rdq_rel_idx,
    output wire                    ev_ecc_ce_valid,
    output wire                    ev_ecc_ue_valid,
    output wire [       SET_W-1:0] ev_ecc_set,
    output wire [       WAY_W-1:0] ev_ecc_way,
    output wire [  `CHX_ECC_W-1:0] ev_ecc_syndrome,
    output wire                    ev_ecc_index_err,
    output wire [       WAY_W-1:0] ev_ecc_ce_way,
    output wire [  `CHX_ECC_W-1:0] ev_ecc_ce_syndrome,
    output wire [         WAY_W:0] ev_ecc_ce_count,
    output wire [         WAY_W:0] ev_ecc_ue_count,
    output wire                    ev_axi_err_valid,
    output wire                    ev_axi_err_write,
    output wire [ `CHX_ARID_W-1:0] ev_axi_err_id,
    output wire [             1:0] ev_axi_err_resp,
    output wire                    ev_proto_err_valid,
    output wire                    ev_proto_err_more,
    output wire [`CHX_AGENT_W-1:0] ev_proto_err_agent,
    output wire [`CHX_PCHAN_W-1:0] ev_proto_err_chan,
    output wire [             2:0] ev_proto_err_opcode,
    output wire [ `CHX_PERR_W-1:0] ev_proto_err_reason,
    output wire                    ev_quar_overflow,
    output wire [`CHX_QUAR_DEPTH-1:0] quar_valid,
    output wire [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    output wire [`CHX_QUAR_DEPTH-1:0] quar_rebuild,
    output wire                    core_ready
);
  /* verilator lint_on UNUSEDPARAM */

  localparam MIX_W = 64;
  localparam IN_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DATH_W + 6 + 1 + `CHX_ARID_W +
      2 + 1 + 1 + `CHX_AWID_W + 2 + `CHX_RAM_W + 1 + 16;
  localparam PIPE_DEPTH = 5;
  localparam RING_DEPTH = 7;
  localparam SEED_W = `CHX_TXNID_W + `CHX_LINE_W;
  localparam SPARE_W = `CHX_RAM_W - `CHX_ROW_W - 3 * `CHX_SET_W;

  wire [IN_W-1:0] all_in = {
    s_req_valid,
    s_req_flit,
    s_rsp_valid,
    s_rsp_flit,
    s_dat_valid,
    s_dat_flit,
    m_snp_crd,
    m_rsp_crd,
    m_dat_crd,
    ar_crd,
    aw_crd,
    w_crd,
    r_event,
    r_id,
    r_resp,
    r_last,
    b_event,
    b_id,
    b_resp,
    ram_rd_data,
    cfg_scrub_en,
    cfg_scrub_interval
  };

  function [MIX_W-1:0] fold;
    input [IN_W-1:0] value;
    integer i;
    begin
      fold = {MIX_W{1'b0}};
      for (i = 0; i < IN_W; i = i + 1) begin
        fold[i%MIX_W] = fold[i%MIX_W] ^ value[i];
      end
    end
  endfunction

  function [`CHX_RAM_W-1:0] make_row;
    input [`CHX_SET_W-1:0] set;
    input [SEED_W-1:0] seed;
    input sweep;
    reg [`CHX_ROW_W-1:0] row;
    integer i;
    begin
      for (i = 0; i < `CHX_ROW_W; i = i + 1) begin
        row[i] = sweep ? 1'b0 : seed[i%SEED_W];
      end
      make_row = {
        {SPARE_W{1'b0}}, set, row[`CHX_ROW_M2], set, row[`CHX_ROW_M1], set, row[`CHX_ROW_M0]
      };
    end
  endfunction

  // Mixing state
  reg [MIX_W-1:0] mix_reg;
  wire [MIX_W-1:0] mix_next = {mix_reg[MIX_W-2:0], mix_reg[MIX_W-1]} ^ fold(all_in);

  // Reset sweep
  reg [`CHX_SET_W-1:0] sweep_set_reg;
  reg sweep_done_reg;

  // Issue and the bank ring
  wire [`CHX_LINE_W-1:0] req_line = s_req_flit[`CHX_REQ_ADDR];
  wire [`CHX_SET_W-1:0] req_set = req_line[`CHX_LINE_SET];
  reg [RING_DEPTH-1:0] ring_valid_reg;
  reg [RING_DEPTH*`CHX_BANK_W-1:0] ring_bank_reg;
  wire ring_busy = ring_valid_reg[RING_DEPTH-1] &&
      (ring_bank_reg[(RING_DEPTH-1)*`CHX_BANK_W+:`CHX_BANK_W] == req_set[`CHX_BANK_W-1:0]);
  wire issue_req = s_req_valid && sweep_done_reg && !ring_busy;
  wire issue_sweep = !sweep_done_reg;
  wire issue = issue_req || issue_sweep;
  wire [`CHX_SET_W-1:0] issue_set = issue_sweep ? sweep_set_reg : req_set;
  wire [SEED_W-1:0] issue_seed = {s_req_flit[`CHX_REQ_TXNID], req_line};

  assign ram_rd_en    = issue_req;
  assign ram_rd_bank  = req_set[`CHX_BANK_W-1:0];
  assign ram_rd_index = req_set[`CHX_SET_W-1:`CHX_BANK_W];

  // Row pipeline, issue to the row-write output register
  reg [PIPE_DEPTH-1:0] pipe_valid_reg;
  reg [PIPE_DEPTH-2:0] pipe_sweep_reg;
  reg [(PIPE_DEPTH-1)*`CHX_SET_W-1:0] pipe_set_reg;
  reg [(PIPE_DEPTH-1)*SEED_W-1:0] pipe_seed_reg;
  reg ram_wr_en_reg;
  reg [`CHX_SET_W-1:0] ram_wr_set_reg;
  reg [`CHX_RAM_W-1:0] ram_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mix_reg        <= {MIX_W{1'b0}};
      sweep_set_reg  <= {`CHX_SET_W{1'b0}};
      sweep_done_reg <= 1'b0;
      ring_valid_reg <= {RING_DEPTH{1'b0}};
      pipe_valid_reg <= {PIPE_DEPTH{1'b0}};
      ram_wr_en_reg  <= 1'b0;
    end else begin
      mix_reg <= mix_next;
      if (issue_sweep) begin
        sweep_set_reg <= sweep_set_reg + 1'b1;
        if (&sweep_set_reg) begin
          sweep_done_reg <= 1'b1;
        end
      end
      ring_valid_reg <= {ring_valid_reg[RING_DEPTH-2:0], issue};
      pipe_valid_reg <= {pipe_valid_reg[PIPE_DEPTH-2:0], issue};
      ram_wr_en_reg  <= pipe_valid_reg[PIPE_DEPTH-2];
    end
  end

  // Pipeline payload, data only
  always @(posedge clk) begin
    ring_bank_reg  <= {ring_bank_reg[(RING_DEPTH-1)*`CHX_BANK_W-1:0], issue_set[`CHX_BANK_W-1:0]};
    pipe_sweep_reg <= {pipe_sweep_reg[PIPE_DEPTH-3:0], issue_sweep};
    pipe_set_reg   <= {pipe_set_reg[(PIPE_DEPTH-2)*`CHX_SET_W-1:0], issue_set};
    pipe_seed_reg  <= {pipe_seed_reg[(PIPE_DEPTH-2)*SEED_W-1:0], issue_seed};
    if (pipe_valid_reg[PIPE_DEPTH-2]) begin
      ram_wr_set_reg <= pipe_set_reg[(PIPE_DEPTH-2)*`CHX_SET_W+:`CHX_SET_W];
      ram_wr_data_reg <= make_row(
          pipe_set_reg[(PIPE_DEPTH-2)*`CHX_SET_W+:`CHX_SET_W],
          pipe_seed_reg[(PIPE_DEPTH-2)*SEED_W+:SEED_W],
          pipe_sweep_reg[PIPE_DEPTH-2]
      );
    end
  end

  assign ram_wr_en    = ram_wr_en_reg;
  assign ram_wr_bank  = ram_wr_set_reg[`CHX_BANK_W-1:0];
  assign ram_wr_index = ram_wr_set_reg[`CHX_SET_W-1:`CHX_BANK_W];
  assign ram_wr_data  = ram_wr_data_reg;
  assign core_ready   = sweep_done_reg;

  // AXI credits, full port-buffer depth after reset
  localparam CRD_W = $clog2(`CHX_AR_BUF_DEPTH + 1);
  localparam [CRD_W-2:0] CRD_PAD = 0;

  reg [CRD_W-1:0] ar_credit_reg;
  reg [CRD_W-1:0] aw_credit_reg;
  reg [CRD_W-1:0] w_credit_reg;

  wire ar_next = mix_next[3] && sweep_done_reg && (ar_credit_reg != {CRD_W{1'b0}});
  wire beat_stored;

  // Two W beats follow each AW, and at most 16 writes have beats still to send
  localparam DUE_W = 6;
  localparam [DUE_W-1:0] DUE_LIMIT = 2 * `CHX_AXI_WR_IDS;
  reg  [DUE_W-1:0] w_due_reg;

  wire aw_next = mix_next[4] && sweep_done_reg && (aw_credit_reg != {CRD_W{1'b0}}) &&
      (w_due_reg < DUE_LIMIT);
  wire w_next = mix_next[5] && sweep_done_reg && (w_credit_reg != {CRD_W{1'b0}}) &&
      (w_due_reg != {DUE_W{1'b0}}) && beat_stored;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_due_reg <= {DUE_W{1'b0}};
    end else begin
      w_due_reg <= w_due_reg + (aw_next ? 6'd2 : 6'd0) - {5'd0, w_next};
    end
  end

  // Line data. Stored beat k goes to line k/2 mod 32 and beat k mod 2, with generation k/64 mod 4,
  // and W beats read them back in the same order once their write has been compared and applied.
  // A beat arriving before core_ready, which the buffer spends on its reset sweep, or while 48
  // stored beats wait for their W gets no write command.
  localparam DCOUNT_W = 8;
  localparam [DCOUNT_W-1:0] STORE_LIMIT = 48;
  localparam STORE_AGE = 6;

  reg s_dat_seen_reg;
  reg [DCOUNT_W-1:0] store_count_reg;
  reg [DCOUNT_W-1:0] read_count_reg;
  reg [STORE_AGE*DCOUNT_W-1:0] store_age_reg;
  reg dbw_valid_reg;
  reg [DCOUNT_W-1:0] dbw_index_reg;
  reg [`CHX_LINE_W-1:0] dbw_addr_reg;
  reg [DCOUNT_W-1:0] w_index_reg;

  wire [DCOUNT_W-1:0] stored_old = store_age_reg[(STORE_AGE-1)*DCOUNT_W+:DCOUNT_W];
  wire [DCOUNT_W-1:0] waiting = store_count_reg - read_count_reg;
  wire store_next = s_dat_seen_reg && sweep_done_reg && (waiting < STORE_LIMIT);
  assign beat_stored = (read_count_reg != stored_old);

  always @(posedge clk) begin
    if (!rst_n) begin
      s_dat_seen_reg  <= 1'b0;
      store_count_reg <= {DCOUNT_W{1'b0}};
      read_count_reg  <= {DCOUNT_W{1'b0}};
      store_age_reg   <= {(STORE_AGE * DCOUNT_W) {1'b0}};
      dbw_valid_reg   <= 1'b0;
    end else begin
      s_dat_seen_reg  <= s_dat_valid;
      store_count_reg <= store_count_reg + {{(DCOUNT_W - 1) {1'b0}}, store_next};
      read_count_reg  <= read_count_reg + {{(DCOUNT_W - 1) {1'b0}}, w_next};
      store_age_reg   <= {store_age_reg[(STORE_AGE-1)*DCOUNT_W-1:0], store_count_reg};
      dbw_valid_reg   <= store_next;
    end
  end

  always @(posedge clk) begin
    if (store_next) begin
      dbw_index_reg <= store_count_reg;
      dbw_addr_reg  <= mix_next[`CHX_LINE_W+5:6];
    end
    if (w_next) begin
      w_index_reg <= read_count_reg;
    end
  end

  assign dbw_valid = dbw_valid_reg;
  assign dbw_line  = {2'b00, dbw_index_reg[5:1]};
  assign dbw_beat  = dbw_index_reg[0];
  assign dbw_gen   = dbw_index_reg[7:6];
  assign dbw_take  = {`CHX_BE_W{1'b1}};
  assign dbw_merge = {`CHX_DB_WORDS{1'b0}};
  assign dbw_addr  = dbw_addr_reg;
  assign w_line    = {2'b00, w_index_reg[5:1]};
  assign w_beat    = w_index_reg[0];
  assign w_gen     = w_index_reg[7:6];
  assign w_last    = w_index_reg[0];

  // Read-data FIFO. RREADY is raised only with room for every beat that the RREADY cycles not yet
  // seen as R events could still bring, and each m_dat beat names the oldest entry with its lap.
  localparam FIFO_SLOTS = 8;
  localparam RCOUNT_W = `CHX_RDF_W + 2;
  localparam RREADY_AGE = 5;

  reg rready_reg;
  reg [RCOUNT_W-1:0] r_count_reg;
  reg [RCOUNT_W-1:0] md_count_reg;
  reg [RREADY_AGE-1:0] rready_age_reg;
  reg [`CHX_RDF_W+1:0] m_dat_slot_reg;

  wire [RCOUNT_W-1:0] r_unnamed = r_count_reg - md_count_reg;
  wire [RCOUNT_W-1:0] r_coming = count_ones(rready_age_reg);
  wire rready_next = mix_next[13] && ((r_unnamed + r_coming) < FIFO_SLOTS);
  wire md_next = mix_next[12] && (r_unnamed != {RCOUNT_W{1'b0}});
  wire [1:0] md_lap = md_count_reg[RCOUNT_W-1:`CHX_RDF_W];

  function [RCOUNT_W-1:0] count_ones;
    input [RREADY_AGE-1:0] bits;
    integer i;
    begin
      count_ones = {RCOUNT_W{1'b0}};
      for (i = 0; i < RREADY_AGE; i = i + 1) begin
        count_ones = count_ones + {{(RCOUNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      r_count_reg    <= {RCOUNT_W{1'b0}};
      md_count_reg   <= {RCOUNT_W{1'b0}};
      rready_age_reg <= {RREADY_AGE{1'b0}};
    end else begin
      r_count_reg    <= r_count_reg + {{(RCOUNT_W - 1) {1'b0}}, r_event};
      md_count_reg   <= md_count_reg + {{(RCOUNT_W - 1) {1'b0}}, md_next};
      rready_age_reg <= {rready_age_reg[RREADY_AGE-2:0], rready_next};
    end
  end

  // the lap is a Gray count of the ring's wraps
  always @(posedge clk) begin
    if (md_next) begin
      m_dat_slot_reg <= {md_lap[1], md_lap[1] ^ md_lap[0], md_count_reg[`CHX_RDF_W-1:0]};
    end
  end

  assign m_dat_slot = m_dat_slot_reg;

  // Control outputs
  reg s_req_crd_reg;
  reg [1:0] s_rsp_crd_reg;
  reg s_dat_crd_reg;
  reg m_snp_valid_reg;
  reg m_rsp_valid_reg;
  reg m_dat_valid_reg;
  reg ar_valid_reg;
  reg aw_valid_reg;
  reg w_valid_reg;
  reg bready_reg;
  reg acc_valid_reg;
  reg rel_valid_reg;
  reg ecc_ce_reg;
  reg ecc_ue_reg;
  reg axi_err_reg;
  reg proto_err_reg;

  // The parity of the whole state drives bready, so one flipped input bit always changes an
  // output in the next cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_credit_reg   <= `CHX_AR_BUF_DEPTH;
      aw_credit_reg   <= `CHX_AW_BUF_DEPTH;
      w_credit_reg    <= `CHX_W_BUF_DEPTH;
      s_req_crd_reg   <= 1'b0;
      s_rsp_crd_reg   <= 2'b00;
      s_dat_crd_reg   <= 1'b0;
      m_snp_valid_reg <= 1'b0;
      m_rsp_valid_reg <= 1'b0;
      m_dat_valid_reg <= 1'b0;
      ar_valid_reg    <= 1'b0;
      aw_valid_reg    <= 1'b0;
      w_valid_reg     <= 1'b0;
      rready_reg      <= 1'b0;
      bready_reg      <= 1'b0;
      acc_valid_reg   <= 1'b0;
      rel_valid_reg   <= 1'b0;
      ecc_ce_reg      <= 1'b0;
      ecc_ue_reg      <= 1'b0;
      axi_err_reg     <= 1'b0;
      proto_err_reg   <= 1'b0;
    end else begin
      ar_credit_reg   <= ar_credit_reg - {CRD_PAD, ar_next} + {CRD_PAD, ar_crd};
      aw_credit_reg   <= aw_credit_reg - {CRD_PAD, aw_next} + {CRD_PAD, aw_crd};
      w_credit_reg    <= w_credit_reg - {CRD_PAD, w_next} + {CRD_PAD, w_crd};
      s_req_crd_reg   <= mix_next[6] && sweep_done_reg;
      s_rsp_crd_reg   <= mix_next[8:7] & {2{sweep_done_reg}};
      s_dat_crd_reg   <= mix_next[9] && sweep_done_reg;
      m_snp_valid_reg <= mix_next[10];
      m_rsp_valid_reg <= mix_next[11];
      m_dat_valid_reg <= md_next;
      ar_valid_reg    <= ar_next;
      aw_valid_reg    <= aw_next;
      w_valid_reg     <= w_next;
      rready_reg      <= rready_next;
      bready_reg      <= ^mix_next;
      acc_valid_reg   <= mix_next[14] && mix_next[15];
      rel_valid_reg   <= mix_next[16] && mix_next[17];
      ecc_ce_reg      <= mix_next[18] && mix_next[19] && mix_next[20];
      ecc_ue_reg      <= mix_next[21] && mix_next[22] && mix_next[23];
      axi_err_reg     <= mix_next[24] && mix_next[25] && mix_next[26];
      proto_err_reg   <= mix_next[27] && mix_next[28] && mix_next[29];
    end
  end

  // Payload outputs, loaded only with their valid and never reset
  reg [`CHX_SNP_W-1:0] m_snp_flit_reg;
  reg [`CHX_RSP_W-1:0] m_rsp_flit_reg;
  reg [`CHX_DATH_W-1:0] m_dat_flit_reg;
  reg [`CHX_LINE_W-1:0] m_dat_addr_reg;
  reg [`CHX_ARID_W-1:0] ar_id_reg;
  reg [`CHX_LINE_W-1:0] ar_line_reg;
  reg [`CHX_AWID_W-1:0] aw_id_reg;
  reg [`CHX_LINE_W-1:0] aw_line_reg;
  reg [`CHX_BE_W-1:0] w_strb_reg;
  reg [`CHX_LINE_W-1:0] w_addr_reg;
  reg [TRK_W-1:0] acc_trk_reg;
  reg [`CHX_AGENT_W-1:0] acc_agent_reg;
  reg [`CHX_TXNID_W-1:0] acc_txnid_reg;
  reg [TRK_W-1:0] rel_trk_reg;
  reg [SET_W-1:0] ecc_set_reg;
  reg [WAY_W-1:0] ecc_way_reg;
  reg [`CHX_ECC_W-1:0] ecc_syndrome_reg;
  reg ecc_index_err_reg;
  reg axi_err_write_reg;

  always @(posedge clk) begin
    if (mix_next[10]) begin
      m_snp_flit_reg <= {mix_next[0], mix_next};
    end
    if (mix_next[11]) begin
      m_rsp_flit_reg <= mix_next[`CHX_RSP_W-1:0];
    end
    if (md_next) begin
      m_dat_flit_reg <= mix_next[`CHX_DATH_W-1:0];
      m_dat_flit_reg[`CHX_DAT_OPCODE] <= `CHX_DAT_COMP_DATA;
      m_dat_addr_reg <= mix_next[`CHX_LINE_W+29:30];
    end
    if (ar_next) begin
      ar_id_reg   <= mix_next[`CHX_ARID_W-1:0];
      ar_line_reg <= mix_next[`CHX_LINE_W+7:8];
    end
    if (aw_next) begin
      aw_id_reg   <= mix_next[`CHX_AWID_W+15:16];
      aw_line_reg <= mix_next[`CHX_LINE_W+23:24];
    end
    if (w_next) begin
      w_strb_reg <= mix_next[`CHX_BE_W+31:32];
      w_addr_reg <= mix_next[`CHX_LINE_W+17:18];
    end
    if (mix_next[14] && mix_next[15]) begin
      acc_trk_reg   <= mix_next[TRK_W+39:40];
      acc_agent_reg <= mix_next[`CHX_AGENT_W+47:48];
      acc_txnid_reg <= mix_next[`CHX_TXNID_W+51:52];
    end
    if (mix_next[16] && mix_next[17]) begin
      rel_trk_reg <= mix_next[TRK_W+55:56];
    end
    if ((mix_next[18] && mix_next[19] && mix_next[20]) ||
        (mix_next[21] && mix_next[22] && mix_next[23])) begin
      ecc_set_reg       <= mix_next[SET_W+31:32];
      ecc_way_reg       <= mix_next[WAY_W+43:44];
      ecc_syndrome_reg  <= mix_next[`CHX_ECC_W+47:48];
      ecc_index_err_reg <= mix_next[60];
    end
    if (mix_next[24] && mix_next[25] && mix_next[26]) begin
      axi_err_write_reg <= mix_next[61];
    end
  end

  assign s_req_crd          = s_req_crd_reg;
  assign s_rsp_crd          = s_rsp_crd_reg;
  assign s_dat_crd          = s_dat_crd_reg;
  assign m_snp_valid        = m_snp_valid_reg;
  assign m_snp_flit         = m_snp_flit_reg;
  assign m_rsp_valid        = m_rsp_valid_reg;
  assign m_rsp_flit         = m_rsp_flit_reg;
  assign m_dat_valid        = m_dat_valid_reg;
  assign m_dat_flit         = m_dat_flit_reg;
  assign m_dat_addr         = m_dat_addr_reg;
  assign ar_valid           = ar_valid_reg;
  assign ar_id              = ar_id_reg;
  assign ar_line            = ar_line_reg;
  assign aw_valid           = aw_valid_reg;
  assign aw_id              = aw_id_reg;
  assign aw_line            = aw_line_reg;
  assign w_valid            = w_valid_reg;
  assign w_strb             = w_strb_reg;
  assign w_addr             = w_addr_reg;
  assign rready             = rready_reg;
  assign bready             = bready_reg;
  assign acc_valid          = acc_valid_reg;
  assign acc_trk            = acc_trk_reg;
  assign acc_agent          = acc_agent_reg;
  assign acc_txnid          = acc_txnid_reg;
  assign rel_valid          = rel_valid_reg;
  assign rel_trk            = rel_trk_reg;
  assign ev_ecc_ce_valid    = ecc_ce_reg;
  assign ev_ecc_ue_valid    = ecc_ue_reg;
  assign ev_ecc_set         = ecc_set_reg;
  assign ev_ecc_way         = ecc_way_reg;
  assign ev_ecc_syndrome    = ecc_syndrome_reg;
  assign ev_ecc_index_err   = ecc_index_err_reg;
  assign ev_ecc_ce_way      = ecc_way_reg;
  assign ev_ecc_ce_syndrome = ecc_syndrome_reg;
  assign ev_ecc_ce_count    = {ecc_way_reg[0], ecc_syndrome_reg[3:0]};
  assign ev_ecc_ue_count    = {ecc_way_reg[1], ecc_syndrome_reg[6:3]};
  assign ev_axi_err_valid   = axi_err_reg;
  assign ev_axi_err_write   = axi_err_write_reg;
  assign ev_proto_err_valid = proto_err_reg;

  // A move comes with every AR, as in the core, and entries end at random
  reg                    rdq_rel_reg;
  reg [       TRK_W-1:0] move_trk_reg;
  reg [       RDQ_W-1:0] move_rdq_reg;
  reg [`CHX_AGENT_W-1:0] move_agent_reg;
  reg [`CHX_TXNID_W-1:0] move_txnid_reg;
  reg                    move_ack_reg;
  reg [       RDQ_W-1:0] rdq_rel_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdq_rel_reg <= 1'b0;
    end else begin
      rdq_rel_reg <= mix_next[33] && mix_next[34];
    end
  end

  always @(posedge clk) begin
    if (ar_next) begin
      move_trk_reg   <= mix_next[TRK_W+1:2];
      move_rdq_reg   <= mix_next[RDQ_W+9:10];
      move_agent_reg <= mix_next[`CHX_AGENT_W+19:20];
      move_txnid_reg <= mix_next[`CHX_TXNID_W+27:28];
      move_ack_reg   <= mix_next[40];
    end
    if (mix_next[33] && mix_next[34]) begin
      rdq_rel_idx_reg <= mix_next[RDQ_W+41:42];
    end
  end

  assign ev_move_valid = ar_valid_reg;
  assign ev_move_trk   = move_trk_reg;
  assign ev_move_rdq   = move_rdq_reg;
  assign ev_move_agent = move_agent_reg;
  assign ev_move_txnid = move_txnid_reg;
  assign ev_move_ack   = move_ack_reg;
  assign rdq_rel_valid = rdq_rel_reg;
  assign rdq_rel_idx   = rdq_rel_idx_reg;

  // Quarantine table. While scrubbing is enabled, an issued request with a TxnID of 0xA0 to 0xAF
  // sets entry TxnID[1:0] to its set, with REBUILD from TxnID[2], or clears it when TxnID[3] is
  // set. The random tests leave scrubbing off, so their table stays empty and the event group
  // stays quiet for the comparator test.
  localparam QUAR_IDX_W = $clog2(`CHX_QUAR_DEPTH);
  localparam [3:0] QUAR_MARK = 4'hA;

  wire [`CHX_TXNID_W-1:0] req_txnid = s_req_flit[`CHX_REQ_TXNID];
  wire [QUAR_IDX_W-1:0] quar_entry = req_txnid[QUAR_IDX_W-1:0];
  wire quar_take = issue_req && cfg_scrub_en && (req_txnid[7:4] == QUAR_MARK);
  wire quar_clear = req_txnid[3];

  reg [`CHX_QUAR_DEPTH-1:0] quar_valid_reg;
  reg [`CHX_QUAR_DEPTH-1:0] quar_rebuild_reg;
  reg [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quar_valid_reg   <= {`CHX_QUAR_DEPTH{1'b0}};
      quar_rebuild_reg <= {`CHX_QUAR_DEPTH{1'b0}};
    end else if (quar_take) begin
      quar_valid_reg[quar_entry]   <= !quar_clear;
      quar_rebuild_reg[quar_entry] <= !quar_clear && req_txnid[2];
    end
  end

  // The set of an entry is never reset, so an empty entry differs between the copies.
  always @(posedge clk) begin
    if (quar_take && !quar_clear) begin
      quar_set_reg[quar_entry*SET_W+:SET_W] <= req_set;
    end
  end

  assign ev_quar_overflow = 1'b0;
  assign quar_valid       = quar_valid_reg;
  assign quar_set         = quar_set_reg;
  assign quar_rebuild     = quar_rebuild_reg;

  // the stub raises no detailed error fields
  assign ev_axi_err_id       = {`CHX_ARID_W{1'b0}};
  assign ev_axi_err_resp     = 2'b00;
  assign ev_proto_err_more   = 1'b0;
  assign ev_proto_err_agent  = {`CHX_AGENT_W{1'b0}};
  assign ev_proto_err_chan   = {`CHX_PCHAN_W{1'b0}};
  assign ev_proto_err_opcode = 3'd0;
  assign ev_proto_err_reason = {`CHX_PERR_W{1'b0}};

endmodule

// One slice core: start-up, and the line-data commands of I/O reads and writes

`include "chx_defines.vh"

module tb_slice_core;

  localparam TRK_W = 6;
  localparam WAY_W = 4;
  localparam ROWS = `CHX_NUM_SETS;
  // The first credit must reach the port within this many cycles of reset release, so it leaves
  // the core no later.
  localparam FIRST_CREDIT_LIMIT = 1100;
  localparam RUN_CYCLES = 1300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic s_req_valid;
  logic [`CHX_REQ_W-1:0] s_req_flit;
  wire s_req_crd;
  logic [1:0] s_rsp_valid;
  logic [2*`CHX_RSP_W-1:0] s_rsp_flit;
  wire [1:0] s_rsp_crd;
  logic s_dat_valid;
  logic [`CHX_DATH_W-1:0] s_dat_flit;
  wire s_dat_crd;
  wire m_snp_valid;
  wire [`CHX_SNP_W-1:0] m_snp_flit;
  logic m_snp_crd;
  wire m_rsp_valid;
  wire [`CHX_RSP_W-1:0] m_rsp_flit;
  logic m_rsp_crd;
  wire m_dat_valid;
  wire [`CHX_DATH_W-1:0] m_dat_flit;
  wire [`CHX_RDF_W+1:0] m_dat_slot;
  wire [`CHX_LINE_W-1:0] m_dat_addr;
  logic m_dat_crd;
  wire ar_valid;
  wire [`CHX_ARID_W-1:0] ar_id;
  wire [`CHX_LINE_W-1:0] ar_line;
  logic ar_crd;
  wire aw_valid;
  wire [`CHX_AWID_W-1:0] aw_id;
  wire [`CHX_LINE_W-1:0] aw_line;
  logic aw_crd;
  wire w_valid;
  wire [`CHX_DBL_W-1:0] w_line;
  wire w_beat;
  wire [1:0] w_gen;
  wire [`CHX_BE_W-1:0] w_strb;
  wire w_last;
  wire [`CHX_LINE_W-1:0] w_addr;
  wire dbw_valid;
  wire [`CHX_DBL_W-1:0] dbw_line;
  wire dbw_beat;
  wire [1:0] dbw_gen;
  wire [`CHX_BE_W-1:0] dbw_take;
  wire [`CHX_DB_WORDS-1:0] dbw_merge;
  wire [`CHX_LINE_W-1:0] dbw_addr;
  logic w_crd;
  wire rready;
  logic r_event;
  logic [`CHX_ARID_W-1:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  wire bready;
  logic b_event;
  logic [`CHX_AWID_W-1:0] b_id;
  logic [1:0] b_resp;
  wire ram_rd_en;
  wire [`CHX_BANK_W-1:0] ram_rd_bank;
  wire [`CHX_INDEX_W-1:0] ram_rd_index;
  logic [`CHX_RAM_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [`CHX_BANK_W-1:0] ram_wr_bank;
  wire [`CHX_INDEX_W-1:0] ram_wr_index;
  wire [`CHX_RAM_W-1:0] ram_wr_data;
  logic cfg_scrub_en;
  logic [15:0] cfg_scrub_interval;
  wire acc_valid;
  wire [TRK_W-1:0] acc_trk;
  wire [`CHX_AGENT_W-1:0] acc_agent;
  wire [`CHX_TXNID_W-1:0] acc_txnid;
  wire rel_valid;
  wire [TRK_W-1:0] rel_trk;
  wire ev_move_valid;
  wire [TRK_W-1:0] ev_move_trk;
  wire [`CHX_RDQ_W-1:0] ev_move_rdq;
  wire [`CHX_AGENT_W-1:0] ev_move_agent;
  wire [`CHX_TXNID_W-1:0] ev_move_txnid;
  wire ev_move_ack;
  wire rdq_rel_valid;
  wire [`CHX_RDQ_W-1:0] rdq_rel_idx;
  wire ev_ecc_ce_valid;
  wire ev_ecc_ue_valid;
  wire [`CHX_SET_W-1:0] ev_ecc_set;
  wire [WAY_W-1:0] ev_ecc_way;
  wire [`CHX_ECC_W-1:0] ev_ecc_syndrome;
  wire ev_ecc_index_err;
  wire [WAY_W-1:0] ev_ecc_ce_way;
  wire [`CHX_ECC_W-1:0] ev_ecc_ce_syndrome;
  wire [WAY_W:0] ev_ecc_ce_count;
  wire [WAY_W:0] ev_ecc_ue_count;
  wire ev_axi_err_valid;
  wire ev_axi_err_write;
  wire [`CHX_ARID_W-1:0] ev_axi_err_id;
  wire [1:0] ev_axi_err_resp;
  wire ev_proto_err_valid;
  wire ev_quar_overflow;
  wire [`CHX_QUAR_DEPTH-1:0] quar_valid;
  wire [`CHX_QUAR_DEPTH*`CHX_SET_W-1:0] quar_set;
  wire [`CHX_QUAR_DEPTH-1:0] quar_rebuild;
  wire ev_proto_err_more;
  wire [`CHX_AGENT_W-1:0] ev_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] ev_proto_err_chan;
  wire [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] ev_proto_err_reason;
  wire core_ready;

  chx_slice_core u_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_req_valid        (s_req_valid),
      .s_req_flit         (s_req_flit),
      .s_req_crd          (s_req_crd),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_flit         (s_rsp_flit),
      .s_rsp_crd          (s_rsp_crd),
      .s_dat_valid        (s_dat_valid),
      .s_dat_flit         (s_dat_flit),
      .s_dat_crd          (s_dat_crd),
      .m_snp_valid        (m_snp_valid),
      .m_snp_flit         (m_snp_flit),
      .m_snp_crd          (m_snp_crd),
      .m_rsp_valid        (m_rsp_valid),
      .m_rsp_flit         (m_rsp_flit),
      .m_rsp_crd          (m_rsp_crd),
      .m_dat_valid        (m_dat_valid),
      .m_dat_flit         (m_dat_flit),
      .m_dat_slot         (m_dat_slot),
      .m_dat_addr         (m_dat_addr),
      .m_dat_crd          (m_dat_crd),
      .ar_valid           (ar_valid),
      .ar_id              (ar_id),
      .ar_line            (ar_line),
      .ar_crd             (ar_crd),
      .aw_valid           (aw_valid),
      .aw_id              (aw_id),
      .aw_line            (aw_line),
      .aw_crd             (aw_crd),
      .w_valid            (w_valid),
      .w_line             (w_line),
      .w_beat             (w_beat),
      .w_gen              (w_gen),
      .w_strb             (w_strb),
      .w_last             (w_last),
      .w_addr             (w_addr),
      .w_crd              (w_crd),
      .dbw_valid          (dbw_valid),
      .dbw_line           (dbw_line),
      .dbw_beat           (dbw_beat),
      .dbw_gen            (dbw_gen),
      .dbw_take           (dbw_take),
      .dbw_merge          (dbw_merge),
      .dbw_addr           (dbw_addr),
      .rready             (rready),
      .r_event            (r_event),
      .r_id               (r_id),
      .r_resp             (r_resp),
      .r_last             (r_last),
      .bready             (bready),
      .b_event            (b_event),
      .b_id               (b_id),
      .b_resp             (b_resp),
      .ram_rd_en          (ram_rd_en),
      .ram_rd_bank        (ram_rd_bank),
      .ram_rd_index       (ram_rd_index),
      .ram_rd_data        (ram_rd_data),
      .ram_wr_en          (ram_wr_en),
      .ram_wr_bank        (ram_wr_bank),
      .ram_wr_index       (ram_wr_index),
      .ram_wr_data        (ram_wr_data),
      .cfg_scrub_en       (cfg_scrub_en),
      .cfg_scrub_interval (cfg_scrub_interval),
      .acc_valid          (acc_valid),
      .acc_trk            (acc_trk),
      .acc_agent          (acc_agent),
      .acc_txnid          (acc_txnid),
      .rel_valid          (rel_valid),
      .rel_trk            (rel_trk),
      .ev_move_valid      (ev_move_valid),
      .ev_move_trk        (ev_move_trk),
      .ev_move_rdq        (ev_move_rdq),
      .ev_move_agent      (ev_move_agent),
      .ev_move_txnid      (ev_move_txnid),
      .ev_move_ack        (ev_move_ack),
      .rdq_rel_valid      (rdq_rel_valid),
      .rdq_rel_idx        (rdq_rel_idx),
      .ev_ecc_ce_valid    (ev_ecc_ce_valid),
      .ev_ecc_ue_valid    (ev_ecc_ue_valid),
      .ev_ecc_set         (ev_ecc_set),
      .ev_ecc_way         (ev_ecc_way),
      .ev_ecc_syndrome    (ev_ecc_syndrome),
      .ev_ecc_index_err   (ev_ecc_index_err),
      .ev_ecc_ce_way      (ev_ecc_ce_way),
      .ev_ecc_ce_syndrome (ev_ecc_ce_syndrome),
      .ev_ecc_ce_count    (ev_ecc_ce_count),
      .ev_ecc_ue_count    (ev_ecc_ue_count),
      .ev_axi_err_valid   (ev_axi_err_valid),
      .ev_axi_err_write   (ev_axi_err_write),
      .ev_axi_err_id      (ev_axi_err_id),
      .ev_axi_err_resp    (ev_axi_err_resp),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_quar_overflow   (ev_quar_overflow),
      .quar_valid         (quar_valid),
      .quar_set           (quar_set),
      .quar_rebuild       (quar_rebuild),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason),
      .core_ready         (core_ready)
  );

  // Tag RAM, read-first, with the read data in the next cycle
  logic [`CHX_RAM_W-1:0] ram[ROWS];

  always @(posedge clk) begin
    if (ram_rd_en) ram_rd_data <= ram[{ram_rd_index, ram_rd_bank}];
    if (ram_wr_en) ram[{ram_wr_index, ram_wr_bank}] <= ram_wr_data;
  end

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name = "startup";

  task automatic error(string what);
    errors++;
    if (errors <= 8) $display("FAIL %s: %s", test_name, what);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
    errors = 0;
  endtask

  // Every agent stays idle, and the memory and the agents return no credits
  initial begin
    s_req_valid = '0;
    s_req_flit = '0;
    s_rsp_valid = '0;
    s_rsp_flit = '0;
    s_dat_valid = '0;
    s_dat_flit = '0;
    m_snp_crd = '0;
    m_rsp_crd = '0;
    m_dat_crd = '0;
    ar_crd = '0;
    aw_crd = '0;
    w_crd = '0;
    r_event = '0;
    r_id = '0;
    r_resp = '0;
    r_last = '0;
    b_event = '0;
    b_id = '0;
    b_resp = '0;
    cfg_scrub_en = '0;
    cfg_scrub_interval = '0;
  end

  // ------------------------------------------------------------------
  // I/O reads and writes with their line-data commands
  //
  // Agent 8 sends ReadOnce and partial WriteUnique to lines that no cluster holds. The testbench
  // plays the shell, the agent and memory. It keeps its own line-data buffer and read-data FIFO,
  // fills them from the payloads of s_dat and R, and checks that the W and CompData commands read
  // back exactly what the requester wrote and what memory returned.

  localparam int IoAgent = 8;
  localparam int DbGap = `CHX_DB_GAP;
  localparam int FifoSlots = 1 << `CHX_RDF_W;

  typedef logic [`CHX_LINE_W-1:0] line_t;
  typedef logic [255:0] beat_t;
  typedef logic [31:0] strb_t;

  typedef struct {
    bit    write;
    line_t line;
    int    txnid;
    int    dbid;
    strb_t be[2];
    beat_t data[2];
    int    beats_sent;
    int    beat_order;
    int    buffer_line;
    int    buffer_gen;
    int    w_beats;
    bit    comp;
    int    cdat_beats;
    int    accepted_at;
  } txn_t;

  typedef struct {
    int    apply_cycle;
    int    line;
    int    beat;
    int    gen;
    strb_t take;
    logic [`CHX_DB_WORDS-1:0] merge;
    beat_t data;
  } buffer_write_t;

  typedef struct {
    beat_t data;
    logic [3:0] written;
    logic [7:0] gen;
  } stored_t;

  txn_t txns[int];
  int txn_of_line[line_t];
  int next_txnid = 0;
  int now = 0;
  int req_credits_held;
  int dat_credits_held;
  int mdat_credits_withheld;
  bit hold_mdat;

  // beats sent on s_dat, by cycle, for the write commands two cycles later
  int sent_txn[int];
  int sent_beat[int];
  buffer_write_t pending[$];
  stored_t buffer[int];

  // memory
  typedef struct {
    int id;
    line_t line;
    int ready;
    int next_beat;
  } mem_read_t;
  mem_read_t mem_reads[$];
  bit rready_at[int];
  bit bready_at[int];
  bit r_next_valid;
  int r_next_id;
  bit r_next_last;
  bit b_next_valid;
  int b_next_id;
  int aw_id_of_line[line_t];
  int b_due[$];
  int b_due_cycle[$];

  // read-data FIFO in port order
  beat_t fifo_data[FifoSlots];
  line_t fifo_line[FifoSlots];
  int fifo_beat[FifoSlots];
  bit fifo_full[FifoSlots];
  bit [1:0] fifo_lap[FifoSlots];
  int fifo_named[FifoSlots];
  int fifo_push = 0;
  bit [1:0] fifo_push_lap = 0;

  // results
  int latency_min;
  int latency_max;
  int r_beats;
  int max_fifo;
  int writes_done;
  int reads_done;
  int read_gap_min;
  int written_at[int];

  function automatic beat_t memory_beat(line_t line, int beat);
    beat_t value;
    for (int word = 0; word < 8; word++)
    value[word*32+:32] = 32'(line) * 32'h9e3779b1 + 32'(beat * 8 + word);
    return value;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < 8; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // byte enables with whole words left out now and then, so some words are never written
  function automatic strb_t random_be();
    strb_t be = strb_t'({$urandom});
    for (int word = 0; word < 4; word++) begin
      if ($urandom_range(3) == 0) be[word*8+:8] = 8'h00;
      else if ($urandom_range(3) == 0) be[word*8+:8] = 8'hff;
    end
    return be;
  endfunction

  // lap count order 00 01 11 10
  function automatic bit [1:0] gray_next(bit [1:0] lap);
    return {lap[0], !lap[1]};
  endfunction

  function automatic void apply_writes();
    while (pending.size() != 0 && pending[0].apply_cycle <= now) begin
      buffer_write_t command = pending.pop_front();
      int key = command.line * 2 + command.beat;
      stored_t stored = buffer.exists(key) ? buffer[key] : '{'0, '0, '0};
      for (int word = 0; word < 4; word++) begin
        if (command.take[word*8+:8] == 0) continue;
        if (command.merge[word]) begin
          for (int index = word * 8; index < word * 8 + 8; index++)
          if (command.take[index]) stored.data[index*8+:8] = command.data[index*8+:8];
        end else begin
          stored.data[word*64+:64] = command.data[word*64+:64];
          stored.written[word] = 1'b1;
          stored.gen[word*2+:2] = 2'(command.gen);
        end
      end
      buffer[key] = stored;
    end
  endfunction

  function automatic void reset_traffic();
    txns.delete();
    txn_of_line.delete();
    sent_txn.delete();
    sent_beat.delete();
    pending = {};
    buffer.delete();
    mem_reads = {};
    rready_at.delete();
    bready_at.delete();
    r_next_valid = 0;
    b_next_valid = 0;
    aw_id_of_line.delete();
    b_due = {};
    b_due_cycle = {};
    foreach (fifo_full[slot]) begin
      fifo_full[slot]  = 0;
      fifo_named[slot] = -100;
    end
    fifo_push = 0;
    fifo_push_lap = 0;
    req_credits_held = 0;
    dat_credits_held = 0;
    mdat_credits_withheld = 0;
    latency_min = 1000;
    latency_max = -1;
    r_beats = 0;
    max_fifo = 0;
    writes_done = 0;
    reads_done = 0;
    read_gap_min = 1000;
    written_at.delete();
  endfunction

  // outputs of the cycle just ended, then inputs for the cycle that starts
  task automatic traffic_cycle(bit issue);

    // credits and ready from the core
    req_credits_held += int'(s_req_crd);
    dat_credits_held += int'(s_dat_crd);
    rready_at[now] = rready;
    bready_at[now] = bready;

    // acceptance
    if (acc_valid) begin
      foreach (txns[key]) begin
        if (txns[key].txnid == int'(acc_txnid) && txns[key].accepted_at < 0) begin
          txns[key].accepted_at = now;
        end
      end
    end

    // responses to the agent
    m_rsp_crd = m_rsp_valid;
    if (m_rsp_valid) begin
      int txnid = int'(m_rsp_flit[`CHX_RSP_TXNID]);
      if (!txns.exists(txnid)) error($sformatf("response to unknown TxnID %0d", txnid));
      else if (m_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_DBID_RESP)
        txns[txnid].dbid = int'(m_rsp_flit[`CHX_RSP_DBID]);
      else if (m_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_COMP) begin
        if (m_rsp_flit[`CHX_RSP_ERR] != `CHX_ERR_OK) error("Comp with an error status");
        txns[txnid].comp = 1;
      end else error($sformatf("response opcode %0d", m_rsp_flit[`CHX_RSP_OPCODE]));
    end

    // buffer write command for the beat of two cycles ago
    if (sent_txn.exists(now - `CHX_DBW_LAT)) begin
      int   key = sent_txn[now-`CHX_DBW_LAT];
      int   beat = sent_beat[now-`CHX_DBW_LAT];
      txn_t t = txns[key];
      if (t.be[beat] == 0) begin
        if (dbw_valid) error("write command for a beat without bytes");
      end else if (!dbw_valid) begin
        error($sformatf("no write command for beat %0d of line %h", beat, t.line));
      end else begin
        if (dbw_take != t.be[beat] || dbw_merge != 0 || dbw_beat != beat[0] || dbw_addr != t.line)
          error($sformatf(
                "write command take %h merge %b beat %0d address %h",
                dbw_take,
                dbw_merge,
                dbw_beat,
                dbw_addr
                ));
        if (t.buffer_line < 0) begin
          txns[key].buffer_line = int'(dbw_line);
          txns[key].buffer_gen  = int'(dbw_gen);
        end else if (int'(dbw_line) != t.buffer_line || int'(dbw_gen) != t.buffer_gen) begin
          error("the two beats of a write name one line and generation");
        end
        pending.push_back('{now + DbGap, int'(dbw_line), beat, int'(dbw_gen), dbw_take, dbw_merge,
                          t.data[beat]});
        written_at[int'(dbw_line)*2+beat] = now;
      end
      sent_txn.delete(now - `CHX_DBW_LAT);
    end else if (dbw_valid) begin
      error("write command without a beat");
    end

    // W command, read from the buffer
    apply_writes();
    if (w_valid) begin
      int key = txn_of_line.exists(w_addr) ? txn_of_line[w_addr] : -1;
      stored_t stored = buffer.exists(
          int'(w_line) * 2 + int'(w_beat)
      ) ? buffer[int'(w_line)*2+int'(w_beat)] : '{'0, '0, '0};
      if (key < 0) begin
        error($sformatf("W command for line %h", w_addr));
      end else begin
        txn_t t = txns[key];
        if (int'(w_line) != t.buffer_line || int'(w_gen) != t.buffer_gen)
          error($sformatf(
                "W command line %0d gen %0d, written to %0d gen %0d",
                w_line,
                w_gen,
                t.buffer_line,
                t.buffer_gen
                ));
        if (int'(w_beat) != t.w_beats || w_last != (t.w_beats == 1) || w_strb != t.be[t.w_beats])
          error($sformatf("W command beat %0d last %b strobes %h", w_beat, w_last, w_strb));
        for (int word = 0; word < 4; word++) begin
          if (w_strb[word*8+:8] != 0 && !(stored.written[word] && stored.gen[word*2+:2] == w_gen))
            error($sformatf("W reads word %0d of line %0d from another use", word, w_line));
        end
        for (int index = 0; index < 32; index++) begin
          if (w_strb[index] && stored.data[index*8+:8] != t.data[w_beat][index*8+:8])
            error($sformatf("W byte %0d of line %h", index, t.line));
        end
        if (written_at.exists(
                int'(w_line) * 2 + int'(w_beat)
            ) && now - written_at[int'(w_line)*2+int'(w_beat)] < read_gap_min)
          read_gap_min = now - written_at[int'(w_line)*2+int'(w_beat)];
        txns[key].w_beats++;
        if (w_last) begin
          b_due.push_back(aw_id_of_line[t.line]);
          b_due_cycle.push_back(now + 10);
        end
      end
    end
    w_crd = w_valid;
    if (aw_valid) aw_id_of_line[aw_line] = int'(aw_id);
    aw_crd = aw_valid;

    // reads: AR to memory, and CompData naming FIFO slots
    if (ar_valid) begin
      int key = txn_of_line.exists(ar_line) ? txn_of_line[ar_line] : -1;
      if (key < 0) error($sformatf("AR for line %h", ar_line));
      else begin
        int latency = now - txns[key].accepted_at;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
      mem_reads.push_back('{int'(ar_id), ar_line, now + 20 + $urandom_range(20), 0});
    end
    ar_crd = ar_valid;
    if (m_dat_valid) begin
      int slot = int'(m_dat_slot[`CHX_RDF_W-1:0]);
      int txnid = int'(m_dat_flit[`CHX_DAT_TXNID]);
      if (!fifo_full[slot] || fifo_lap[slot] != m_dat_slot[`CHX_RDF_W+:2])
        error($sformatf("CompData names FIFO slot %0d, which holds no beat", slot));
      else if (!txns.exists(
              txnid
          ) || fifo_line[slot] != txns[txnid].line || m_dat_addr != fifo_line[slot] ||
              int'(m_dat_flit[`CHX_DAT_BEAT]) != fifo_beat[slot])
        error($sformatf(
              "CompData of TxnID %0d names slot %0d of line %h", txnid, slot, fifo_line[slot]));
      else if (m_dat_flit[`CHX_DAT_OPCODE] != `CHX_DAT_COMP_DATA ||
               m_dat_flit[`CHX_DAT_ERR] != `CHX_ERR_OK)
        error("CompData header");
      else txns[txnid].cdat_beats++;
      fifo_full[slot]  = 0;
      fifo_named[slot] = now;
      if (hold_mdat) mdat_credits_withheld++;
    end
    m_dat_crd = m_dat_valid && !hold_mdat;
    if (!hold_mdat && mdat_credits_withheld > 0) begin
      m_dat_crd = 1'b1;
      mdat_credits_withheld--;
    end
    if (m_snp_valid) error("snoop sent for a line nobody holds");

    // R at the port, seen by the core one cycle later
    r_event = r_next_valid;
    r_id = `CHX_ARID_W'(r_next_id);
    r_last = r_next_last;
    r_resp = `CHX_AXI_OKAY;
    r_next_valid = 0;
    if (rready_at.exists(now - 3) && rready_at[now-3]) begin
      int pick = -1;
      foreach (mem_reads[i])
      if (pick < 0 && mem_reads[i].ready <= now && $urandom_range(3) != 0) pick = i;
      if (pick >= 0) begin
        mem_read_t read = mem_reads[pick];
        if (fifo_full[fifo_push] || fifo_named[fifo_push] + 2 > now)
          error($sformatf(
                "R beat into FIFO slot %0d before its last CompData was compared", fifo_push));
        fifo_data[fifo_push] = memory_beat(read.line, read.next_beat);
        fifo_line[fifo_push] = read.line;
        fifo_beat[fifo_push] = read.next_beat;
        fifo_full[fifo_push] = 1;
        fifo_lap[fifo_push]  = fifo_push_lap;
        if (fifo_push == FifoSlots - 1) fifo_push_lap = gray_next(fifo_push_lap);
        fifo_push = (fifo_push + 1) % FifoSlots;
        r_beats++;
        r_next_valid = 1;
        r_next_id = read.id;
        r_next_last = read.next_beat == 1;
        if (read.next_beat == 1) mem_reads.delete(pick);
        else mem_reads[pick].next_beat = 1;
      end
    end
    begin
      int held = 0;
      foreach (fifo_full[slot]) held += int'(fifo_full[slot]);
      if (held > max_fifo) max_fifo = held;
    end

    // B at the port, seen by the core one cycle later
    b_event = b_next_valid;
    b_id = `CHX_AWID_W'(b_next_id);
    b_resp = `CHX_AXI_OKAY;
    b_next_valid = 0;
    if (b_due.size() != 0 && b_due_cycle[0] <= now && bready_at.exists(
            now - 3
        ) && bready_at[now-3]) begin
      b_next_valid = 1;
      b_next_id = b_due.pop_front();
      void'(b_due_cycle.pop_front());
    end

    // data beats of writes that have their DBID, in either beat order
    s_dat_valid = 1'b0;
    s_dat_flit  = '0;
    if (dat_credits_held > 0 && $urandom_range(3) != 0) begin
      foreach (txns[key]) begin
        if (txns[key].write && txns[key].dbid >= 0 && txns[key].beats_sent < 2 && !s_dat_valid) begin
          int beat = txns[key].beats_sent == 0 ? txns[key].beat_order : 1 - txns[key].beat_order;
          s_dat_valid = 1'b1;
          s_dat_flit[`CHX_DAT_OPCODE] = `CHX_DAT_NCB_WR_DATA;
          s_dat_flit[`CHX_DAT_AGENT] = `CHX_AGENT_W'(IoAgent);
          s_dat_flit[`CHX_DAT_TXNID] = `CHX_TXNID_W'(txns[key].dbid);
          s_dat_flit[`CHX_DAT_BEAT] = beat[0];
          s_dat_flit[`CHX_DAT_BE] = txns[key].be[beat];
          s_dat_flit[`CHX_DAT_STATE] = `CHX_ST_I;
          txns[key].beats_sent++;
          sent_txn[now]  = key;
          sent_beat[now] = beat;
          dat_credits_held--;
        end
      end
    end

    // new requests
    s_req_valid = 1'b0;
    s_req_flit  = '0;
    if (issue && req_credits_held > 0 && txns.size() < 40 && $urandom_range(2) == 0) begin
      txn_t t;
      int   txnid = next_txnid;
      next_txnid = (next_txnid + 1) % 256;
      t.write = $urandom_range(1);
      t.line = line_t'({$urandom_range(1 << 20), 2'b00});
      while (txn_of_line.exists(t.line)) t.line = t.line + 34'h40;
      t.txnid = txnid;
      t.dbid = -1;
      t.beats_sent = 0;
      t.beat_order = $urandom_range(1);
      t.buffer_line = -1;
      t.buffer_gen = -1;
      t.w_beats = 0;
      t.comp = 0;
      t.cdat_beats = 0;
      t.accepted_at = -1;
      for (int beat = 0; beat < 2; beat++) begin
        t.be[beat]   = random_be();
        t.data[beat] = random_beat();
      end
      txns[txnid] = t;
      txn_of_line[t.line] = txnid;
      s_req_valid = 1'b1;
      s_req_flit[`CHX_REQ_OPCODE] = t.write ? `CHX_OP_WRITE_UNIQUE : `CHX_OP_READ_ONCE;
      s_req_flit[`CHX_REQ_SRCID] = `CHX_AGENT_W'(IoAgent);
      s_req_flit[`CHX_REQ_TXNID] = `CHX_TXNID_W'(txnid);
      s_req_flit[`CHX_REQ_ADDR] = t.line;
      req_credits_held--;
    end

    // finished transactions
    begin
      int finished[$];
      foreach (txns[key]) begin
        if (txns[key].write ? (txns[key].comp && txns[key].w_beats == 2) : txns[key].cdat_beats == 2)
          finished.push_back(key);
      end
      foreach (finished[i]) begin
        if (txns[finished[i]].write) writes_done++;
        else reads_done++;
        txn_of_line.delete(txns[finished[i]].line);
        txns.delete(finished[i]);
      end
    end
  endtask

  // Reset, then traffic for the given number of cycles with m_dat credits held back for stretches,
  // then a drain. Every transaction must end, and the first snoop or read of every accepted
  // request must leave a fixed number of cycles after acceptance.
  task automatic line_commands(int cycles);
    int limit;
    start(1);
    reset_traffic();
    req_credits_held = `CHX_REQ_DEPTH;
    dat_credits_held = `CHX_DAT_DEPTH;

    // the agents' own buffers, credited once after reset
    m_rsp_crd = 1'b1;
    m_dat_crd = 1'b1;
    m_snp_crd = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #1;
      now++;
    end
    m_snp_crd = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      hold_mdat = (cycle / 200) % 3 == 1;
      @(posedge clk);
      #1;
      now++;
      traffic_cycle(1);
    end
    hold_mdat = 0;
    limit = now + 2000;
    while (txns.size() != 0 && now < limit) begin
      @(posedge clk);
      #1;
      now++;
      traffic_cycle(0);
    end
    if (txns.size() != 0) error($sformatf("%0d transactions never ended", txns.size()));
    foreach (fifo_full[slot])
      if (fifo_full[slot]) error($sformatf("FIFO slot %0d never named", slot));
    if (latency_min != latency_max)
      error($sformatf("acceptance to AR from %0d to %0d cycles", latency_min, latency_max));
    if (max_fifo != FifoSlots) error($sformatf("read-data FIFO filled to %0d slots", max_fifo));
    if (writes_done < 100 || reads_done < 100)
      error($sformatf("%0d writes and %0d reads completed", writes_done, reads_done));
    $display("%0d writes, %0d reads, acceptance to AR %0d cycles, FIFO filled to %0d slots",
             writes_done, reads_done, latency_min, max_fifo);
    $display("fewest cycles from a beat's last write command to its W command %0d", read_gap_min);
  endtask

  // Reset of the given length, then the sweep and the credits of an idle slice. Each set must be
  // written exactly once, core_ready must rise no earlier than one cycle per set and stay high,
  // and no credit, RREADY or BREADY may come before it.
  task automatic start(int length);
    int writes[ROWS];
    int ready_cycle = -1;
    int first_credit = -1;
    int req_credits = 0;
    int rsp_credits[2] = '{0, 0};
    int dat_credits = 0;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (length) begin
      @(posedge clk);
      #2;
      if (core_ready !== 1'b0) error("core_ready in reset");
    end
    #1;
    rst_n = 1'b1;
    foreach (writes[row]) writes[row] = 0;
    // cycle counts the clock edges since the release, so the first sampled edge is cycle 1
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #2;
      if (ram_wr_en === 1'b1) writes[{ram_wr_index, ram_wr_bank}]++;
      if (ready_cycle < 0 && core_ready === 1'b1) ready_cycle = cycle;
      if (ready_cycle >= 0 && core_ready !== 1'b1)
        error($sformatf("core_ready fell in cycle %0d", cycle));
      if (ready_cycle < 0 && (s_req_crd || (|s_rsp_crd) || s_dat_crd || rready || bready))
        error($sformatf("credit or ready in cycle %0d before core_ready", cycle));
      if (dbw_valid !== 1'b0 || w_valid !== 1'b0 || m_dat_valid !== 1'b0)
        error($sformatf("line-data command in cycle %0d of an idle slice", cycle));
      if (first_credit < 0 && s_req_crd) first_credit = cycle;
      req_credits += int'(s_req_crd);
      rsp_credits[0] += int'(s_rsp_crd[0]);
      rsp_credits[1] += int'(s_rsp_crd[1]);
      dat_credits += int'(s_dat_crd);
    end
    if (ready_cycle < 0) error("core_ready never rose");
    else if (ready_cycle < ROWS) error($sformatf("core_ready after %0d cycles", ready_cycle));
    if (first_credit < 0 || first_credit > FIRST_CREDIT_LIMIT)
      error($sformatf("first request credit in cycle %0d", first_credit));
    foreach (writes[row])
      if (writes[row] != 1) error($sformatf("set %0d written %0d times", row, writes[row]));
    if (req_credits != `CHX_REQ_DEPTH || rsp_credits[0] != `CHX_RSP_DEPTH ||
        rsp_credits[1] != `CHX_RSP_DEPTH || dat_credits != `CHX_DAT_DEPTH)
      error(
          $sformatf(
          "credits %0d, %0d and %0d, %0d", req_credits, rsp_credits[0], rsp_credits[1], dat_credits
          ));
  endtask

  initial begin
    test_name = "reset_from_random_state";
    start(1);
    end_test();

    // a second reset in mid-sweep starts the sweep again
    test_name = "reset_mid_sweep";
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (500) @(posedge clk);
    start(3);
    end_test();

    test_name = "line_commands";
    line_commands(3000);
    end_test();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "slice core test failed");
    $finish;
  end

endmodule

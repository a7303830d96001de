// Functional coverage of the top level, sampled once a cycle before the testbench tick

  // Encodings of the sampled values
  localparam int COV_MISS = 0;
  localparam int COV_REQUESTER_ONLY = 1;
  localparam int COV_SHARED = 2;
  localparam int COV_OWNED = 3;
  localparam int COV_EXCLUSIVE = 4;
  localparam int COV_MODIFIED = 5;

  localparam int COV_RESP_I = 0;
  localparam int COV_RESP_S = 1;
  localparam int COV_FWDED_I = 2;
  localparam int COV_FWDED_S = 3;
  localparam int COV_FWDED_E = 4;
  localparam int COV_FWDED_O = 5;
  localparam int COV_FWDED_M = 6;
  localparam int COV_RESP_DATA = 7;

  localparam int COV_BACKINV_WB_RACE = 0;
  localparam int COV_CE_ON_VICTIM = 1;
  localparam int COV_DIVERGE_AT_GRANT = 2;
  localparam int COV_WRITE_READ2 = 3;
  localparam int COV_RESET_X = 4;
  localparam int COV_RESET_AGAIN = 5;

  // Request opcode against the holders at acceptance, as the clusters' caches show them
  covergroup cg_request with function sample (int opcode, int lookup);
    cp_opcode: coverpoint opcode {
      bins read_shared = {`CHX_OP_READ_SHARED};
      bins read_unique = {`CHX_OP_READ_UNIQUE};
      bins clean_unique = {`CHX_OP_CLEAN_UNIQUE};
      bins read_once = {`CHX_OP_READ_ONCE};
      bins write_back = {`CHX_OP_WRITE_BACK};
      bins evict = {`CHX_OP_EVICT};
      bins write_unique = {`CHX_OP_WRITE_UNIQUE};
    }
    cp_lookup: coverpoint lookup {
      bins miss = {COV_MISS};
      bins requester_only = {COV_REQUESTER_ONLY};
      bins shared = {COV_SHARED};
      bins owned = {COV_OWNED};
      bins exclusive = {COV_EXCLUSIVE};
      bins modified = {COV_MODIFIED};
    }
    x_opcode_lookup: cross cp_opcode, cp_lookup;
  endgroup

  // Snoop type against its answer. Only the answers of the cluster-cache table are bins, so the
  // pair is one value (snoop opcode times 8 plus answer) rather than a cross.
  covergroup cg_snoop with function sample (int pair);
    cp_answer: coverpoint pair {
      bins shared_fwd_fwded_s = {`CHX_SNP_SHARED_FWD * 8 + COV_FWDED_S};
      bins shared_fwd_fwded_o = {`CHX_SNP_SHARED_FWD * 8 + COV_FWDED_O};
      bins shared_fwd_resp_s = {`CHX_SNP_SHARED_FWD * 8 + COV_RESP_S};
      bins shared_fwd_resp_i = {`CHX_SNP_SHARED_FWD * 8 + COV_RESP_I};
      bins unique_fwd_fwded_i = {`CHX_SNP_UNIQUE_FWD * 8 + COV_FWDED_I};
      bins unique_fwd_resp_i = {`CHX_SNP_UNIQUE_FWD * 8 + COV_RESP_I};
      bins once_fwd_fwded_s = {`CHX_SNP_ONCE_FWD * 8 + COV_FWDED_S};
      bins once_fwd_fwded_e = {`CHX_SNP_ONCE_FWD * 8 + COV_FWDED_E};
      bins once_fwd_fwded_o = {`CHX_SNP_ONCE_FWD * 8 + COV_FWDED_O};
      bins once_fwd_fwded_m = {`CHX_SNP_ONCE_FWD * 8 + COV_FWDED_M};
      bins once_fwd_resp_s = {`CHX_SNP_ONCE_FWD * 8 + COV_RESP_S};
      bins once_fwd_resp_i = {`CHX_SNP_ONCE_FWD * 8 + COV_RESP_I};
      bins invalid_resp_i = {`CHX_SNP_INVALID * 8 + COV_RESP_I};
      bins invalid_resp_data = {`CHX_SNP_INVALID * 8 + COV_RESP_DATA};
      bins clean_inv_resp_i = {`CHX_SNP_CLEAN_INV * 8 + COV_RESP_I};
      bins clean_inv_resp_data = {`CHX_SNP_CLEAN_INV * 8 + COV_RESP_DATA};
      bins clean_inv_set_resp_i = {`CHX_SNP_CLEAN_INV_SET * 8 + COV_RESP_I};
    }
  endgroup

  covergroup cg_credit with function sample (int opcode, int pcrdtype);
    cp_opcode: coverpoint opcode {
      bins retry_ack = {`CHX_RSP_RETRY_ACK};
      bins pcrd_grant = {`CHX_RSP_PCRD_GRANT};
    }
    cp_class: coverpoint pcrdtype {
      bins general = {0};
      bins copy_back = {1};
    }
    x_opcode_class: cross cp_opcode, cp_class;
  endgroup

  // Events of the fault table, taken from the compared events at the register block
  covergroup cg_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins corrected_tag = {0};
      bins uncorrectable_tag = {1};
      bins set_index_mismatch = {2};
      bins axi_read = {3};
      bins axi_write = {4};
      bins protocol = {5};
      bins divergence = {8 + `CHX_CAUSE_DIVERGE};
      bins port_buffer = {8 + `CHX_CAUSE_PORTBUF};
      bins config_parity = {8 + `CHX_CAUSE_CFGPAR};
      bins quarantine_overflow = {8 + `CHX_CAUSE_QUAR_OVF};
    }
  endgroup

  covergroup cg_protocol with function sample (int reason);
    cp_reason: coverpoint reason {
      bins opcode = {`CHX_PERR_OPCODE};
      bins state = {`CHX_PERR_STATE};
      bins err = {`CHX_PERR_ERR};
      bins beat = {`CHX_PERR_BEAT};
      bins byte_enable = {`CHX_PERR_BE};
      bins unmatched = {`CHX_PERR_UNMATCHED};
    }
  endgroup

  // Injection tests as they fire, the test times 16 plus its variant
  covergroup cg_inject with function sample (int kind);
    cp_kind: coverpoint kind {
      bins array_write_single = {0};
      bins array_write_double = {1};
      bins array_read_single = {2};
      bins array_read_double = {3};
      bins comparator_recorded = {16};
      bins comparator_fencing = {17};
      bins pipe_main_cycle = {32 + `CHX_PIPE_TRIG_CYCLE};
      bins pipe_main_grant = {32 + `CHX_PIPE_TRIG_GRANT};
      bins pipe_main_snoop = {32 + `CHX_PIPE_TRIG_SNOOP};
      bins pipe_main_acceptance = {32 + `CHX_PIPE_TRIG_ACC};
      bins pipe_shadow_cycle = {36 + `CHX_PIPE_TRIG_CYCLE};
      bins pipe_shadow_grant = {36 + `CHX_PIPE_TRIG_GRANT};
      bins pipe_shadow_snoop = {36 + `CHX_PIPE_TRIG_SNOOP};
      bins pipe_shadow_acceptance = {36 + `CHX_PIPE_TRIG_ACC};
    }
  endgroup

  // Memory side: read- and write-back queue entries from the probes, read and write IDs from the
  // memory model
  covergroup cg_memory with function sample (int reads, int writes, int queued, int write_queued);
    cp_read_ids: coverpoint reads {
      bins none = {0};
      bins some = {[1 : `CHX_AXI_RD_IDS - 1]};
      bins all = {`CHX_AXI_RD_IDS};
    }
    cp_write_ids: coverpoint writes {
      bins none = {0};
      bins some = {[1 : `CHX_AXI_WR_IDS - 1]};
      bins all = {`CHX_AXI_WR_IDS};
    }
    cp_read_queue: coverpoint queued {
      bins empty = {0};
      bins some = {[1 : `CHX_RDQ_DEPTH - 1]};
      bins full = {`CHX_RDQ_DEPTH};
    }
    cp_write_queue: coverpoint write_queued {
      bins empty = {0};
      bins some = {[1 : `CHX_WBQ_DEPTH - 1]};
      bins full = {`CHX_WBQ_DEPTH};
    }
  endgroup

  covergroup cg_corner with function sample (int corner);
    cp_corner: coverpoint corner {
      bins backinv_writeback_race = {COV_BACKINV_WB_RACE};
      bins corrected_on_victim = {COV_CE_ON_VICTIM};
      bins divergence_at_grant = {COV_DIVERGE_AT_GRANT};
      bins deferred_write_read2 = {COV_WRITE_READ2};
      bins reset_release_random_taps = {COV_RESET_X};
      bins reset_release_again = {COV_RESET_AGAIN};
    }
  endgroup

  // Line-data buffer: every line written by a buffer command and read by a W command
  localparam int COV_DB_LINES = `CHX_NUM_TRK + `CHX_WBQ_DEPTH;

  covergroup cg_data_write_line with function sample (int line);
    cp_line: coverpoint line {bins line[] = {[0 : COV_DB_LINES - 1]};}
  endgroup

  covergroup cg_data_w_line with function sample (int line);
    cp_line: coverpoint line {bins line[] = {[0 : COV_DB_LINES - 1]};}
  endgroup

  // Merges by the kind of the second beat, and a merge that holds back a W stream
  localparam int COV_MERGE_WRITE_FIRST = 0;
  localparam int COV_MERGE_SNOOP_FIRST = 1;
  localparam int COV_MERGE_W_WAITS = 2;

  covergroup cg_data_merge with function sample (int kind);
    cp_kind: coverpoint kind {
      bins write_then_snoop = {COV_MERGE_WRITE_FIRST};
      bins snoop_then_write = {COV_MERGE_SNOOP_FIRST};
      bins merge_while_w_waits = {COV_MERGE_W_WAITS};
    }
  endgroup

  // Line-data words by the port that read them (DCE_LOG and DUE_LOG PORT) times 4 plus the outcome
  localparam int COV_WORD_CE = 0;
  localparam int COV_WORD_UE = 1;
  localparam int COV_WORD_ADDR = 2;
  localparam int COV_WORD_GEN = 3;

  covergroup cg_data_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins w_corrected = {0 * 4 + COV_WORD_CE};
      bins w_uncorrectable = {0 * 4 + COV_WORD_UE};
      bins w_address_mismatch = {0 * 4 + COV_WORD_ADDR};
      bins w_generation_mismatch = {0 * 4 + COV_WORD_GEN};
      bins m_dat_corrected = {1 * 4 + COV_WORD_CE};
      bins m_dat_uncorrectable = {1 * 4 + COV_WORD_UE};
      bins m_dat_address_mismatch = {1 * 4 + COV_WORD_ADDR};
      bins m_dat_lap_mismatch = {1 * 4 + COV_WORD_GEN};
      bins merge_corrected = {2 * 4 + COV_WORD_CE};
      bins merge_uncorrectable = {2 * 4 + COV_WORD_UE};
      bins merge_address_mismatch = {2 * 4 + COV_WORD_ADDR};
      bins merge_generation_mismatch = {2 * 4 + COV_WORD_GEN};
      bins array_test_one_bit = {3 * 4 + COV_WORD_CE};
      bins array_test_two_bits = {3 * 4 + COV_WORD_UE};
      bins array_test_row_mismatch = {3 * 4 + COV_WORD_ADDR};
    }
  endgroup

  // Read queue full, by the entries whose CompData has left and whose CompAck is still held
  covergroup cg_read_queue_full with function sample (int held);
    cp_acks_held: coverpoint held {
      bins none = {0};
      bins some = {[1 : `CHX_RDQ_DEPTH - 1]};
      bins all = {`CHX_RDQ_DEPTH};
    }
  endgroup

  cg_request  cov_request = new;
  cg_snoop    cov_snoop = new;
  cg_credit   cov_credit = new;
  cg_error    cov_error = new;
  cg_protocol cov_protocol = new;
  cg_inject   cov_inject = new;
  cg_memory   cov_memory = new;
  cg_corner   cov_corner = new;
  cg_data_write_line cov_data_write_line = new;
  cg_data_w_line     cov_data_w_line = new;
  cg_data_merge      cov_data_merge = new;
  cg_data_error      cov_data_error = new;
  cg_read_queue_full cov_read_queue_full = new;

  // Probes inside each slice
  logic [3:0] cov_ce, cov_ue, cov_index_err, cov_axi_err, cov_axi_err_write, cov_proto_err;
  logic [3:0] cov_victim_ce, cov_divergence, cov_main_grant, cov_rd_en;
  logic [3*4-1:0] cov_fired, cov_proto_reason;
  logic [4*4-1:0] cov_inj_array, cov_inj_pipe;
  logic [3:0] cov_inj_cmp;
  logic [`CHX_CAUSE_W*4-1:0] cov_cause;
  logic [10*4-1:0] cov_rd_row;
  logic [3:0] cov_merge, cov_wce, cov_wue, cov_w_mismatch, cov_dce, cov_due, cov_d_mismatch;
  logic [2*4-1:0] cov_d_port;
  logic [`CHX_DCHK_W*4-1:0] cov_w_syndrome, cov_d_syndrome;

  for (genvar k = 0; k < 4; k++) begin : g_cov_probe
    assign cov_ce[k] = u_dut.g_slice[k].u_slice.u_regs.ev_ecc_ce_valid;
    assign cov_ue[k] = u_dut.g_slice[k].u_slice.u_regs.ev_ecc_ue_valid;
    assign cov_index_err[k] = u_dut.g_slice[k].u_slice.u_regs.ev_ecc_index_err;
    assign cov_axi_err[k] = u_dut.g_slice[k].u_slice.u_regs.ev_axi_err_valid;
    assign cov_axi_err_write[k] = u_dut.g_slice[k].u_slice.u_regs.ev_axi_err_write;
    assign cov_proto_err[k] = u_dut.g_slice[k].u_slice.u_regs.ev_proto_err_valid;
    assign cov_proto_reason[k*3+:3] = u_dut.g_slice[k].u_slice.u_regs.ev_proto_err_reason;
    assign cov_cause[k*`CHX_CAUSE_W+:`CHX_CAUSE_W] = u_dut.g_slice[k].u_slice.u_regs.fault_cause;
    assign cov_fired[k*3+:3] = u_dut.g_slice[k].u_slice.u_regs.inj_fired;
    assign cov_inj_array[k*4+:4] = 4'(2 * u_dut.g_slice[k].u_slice.u_regs.inj_array_target
                                      + 2'(u_dut.g_slice[k].u_slice.u_regs.inj_array_double));
    assign cov_inj_cmp[k] = u_dut.g_slice[k].u_slice.u_regs.inj_cmp_fence;
    assign cov_inj_pipe[k*4+:4] = {
      1'b0, u_dut.g_slice[k].u_slice.u_regs.inj_pipe_shadow, u_dut.g_slice[k].u_slice.u_regs.inj_pipe_trigger
    };

    // the eviction of a pass in stage D and the tag error reported for the same pass
    assign cov_victim_ce[k] =
        u_dut.g_slice[k].u_slice.u_core_main.u_sf_pipe.ev_ecc_ce_valid &&
        u_dut.g_slice[k].u_slice.u_core_main.u_sf_pipe.u_decide.d_ev_valid &&
        u_dut.g_slice[k].u_slice.u_core_main.u_sf_pipe.ev_ecc_way ==
        u_dut.g_slice[k].u_slice.u_core_main.u_sf_pipe.u_decide.plru_victim;

    assign cov_divergence[k] = u_dut.g_slice[k].u_slice.u_lockstep.divergence;
    assign cov_main_grant[k] =
        u_dut.g_slice[k].u_slice.main_m_rsp_valid &&
        u_dut.g_slice[k].u_slice.main_m_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_PCRD_GRANT;
    // buffer write commands that read-modify-write a word, and the line-data word events
    assign cov_merge[k] = u_dut.g_slice[k].u_slice.u_core_main.dbw_valid &&
        |u_dut.g_slice[k].u_slice.u_core_main.dbw_merge;
    assign cov_wce[k] = u_dut.g_slice[k].u_slice.u_regs.ev_wce_valid;
    assign cov_wue[k] = u_dut.g_slice[k].u_slice.u_regs.ev_wue_valid;
    assign cov_w_mismatch[k] = u_dut.g_slice[k].u_slice.u_regs.ev_w_mismatch;
    assign cov_w_syndrome[k*`CHX_DCHK_W+:`CHX_DCHK_W] = u_dut.g_slice[k].u_slice.u_regs.ev_w_syndrome;
    assign cov_dce[k] = u_dut.g_slice[k].u_slice.u_regs.ev_dce_valid;
    assign cov_due[k] = u_dut.g_slice[k].u_slice.u_regs.ev_due_valid;
    assign cov_d_mismatch[k] = u_dut.g_slice[k].u_slice.u_regs.ev_d_mismatch;
    assign cov_d_port[k*2+:2] = u_dut.g_slice[k].u_slice.u_regs.ev_d_port;
    assign cov_d_syndrome[k*`CHX_DCHK_W+:`CHX_DCHK_W] = u_dut.g_slice[k].u_slice.u_regs.ev_d_syndrome;

    assign cov_rd_en[k] = u_dut.g_slice[k].u_slice.main_ram_rd_en;
    assign cov_rd_row[k*10+:10] = 10'({
      u_dut.g_slice[k].u_slice.main_ram_rd_bank, u_dut.g_slice[k].u_slice.main_ram_rd_index
    });
  end

  // Requests seen at s_req until their first acceptance, and snoops until their answers
  typedef struct {
    int    opcode;
    line_t line;
  } cov_req_t;

  cov_req_t    cov_req_open[bit [13:0]];
  int          cov_snp_open[bit [13:0]];
  line_t       cov_wb_line[bit [13:0]];
  int          cov_wb_count[bit [37:0]];
  logic [3:0]  cov_grant_q1, cov_grant_q2, cov_divergence_q;
  logic [10*4-1:0] cov_rd_row_q1, cov_rd_row_q2;
  logic [3:0]  cov_rd_en_q1, cov_rd_en_q2;
  logic [`CHX_CAUSE_W*4-1:0] cov_cause_q;
  bit          cov_rst_seen, cov_released;
  logic [3:0]  cov_w_q1, cov_w_q2, cov_merge_q1;
  bit [2:0]    cov_sdat_op_q1[4], cov_sdat_op_q2[4];
  bit          cov_rdq_ack_due[4][`CHX_RDQ_DEPTH], cov_rdq_data_done[4][`CHX_RDQ_DEPTH];

  function automatic int cov_lookup(int agent, line_t line);
    int strongest = COV_MISS;
    for (int a = 0; a < 8; a++) begin
      int state = env.cl[a].state_of(line);
      int bin = COV_MISS;
      if (state == `CHX_ST_I) continue;
      if (a == agent) bin = COV_REQUESTER_ONLY;
      else if (state == `CHX_ST_S) bin = COV_SHARED;
      else if (state == `CHX_ST_O) bin = COV_OWNED;
      else if (state == `CHX_ST_E) bin = COV_EXCLUSIVE;
      else bin = COV_MODIFIED;
      if (bin > strongest) strongest = bin;
    end
    return strongest;
  endfunction

  function automatic int cov_answer(int opcode, int state);
    if (opcode == `CHX_RSP_SNP_RESP) return state == `CHX_ST_S ? COV_RESP_S : COV_RESP_I;
    case (state)
      `CHX_ST_S: return COV_FWDED_S;
      `CHX_ST_E: return COV_FWDED_E;
      `CHX_ST_O: return COV_FWDED_O;
      `CHX_ST_M: return COV_FWDED_M;
      default:   return COV_FWDED_I;
    endcase
  endfunction

  function automatic void cov_snoop_answer(int k, int agent, int txnid, int answer);
    bit [13:0] key = {2'(k), 4'(agent), 8'(txnid)};
    if (!cov_snp_open.exists(key)) return;
    cov_snoop.sample(cov_snp_open[key] * 8 + answer);
    cov_snp_open.delete(key);
  endfunction

  // A mismatch whose syndrome is the column of F[8] or F[11] differs in the generation or lap
  // alone, and any other mismatch in the place the word was read from.
  function automatic int cov_word(bit ce, bit mismatch, bit [`CHX_DCHK_W-1:0] syndrome);
    if (ce) return COV_WORD_CE;
    if (!mismatch) return COV_WORD_UE;
    return syndrome == 8'h7f || syndrome == 8'h5b ? COV_WORD_GEN : COV_WORD_ADDR;
  endfunction

  function automatic void cover_sample();
    // reset releases
    if (!rst_n) begin
      cov_rst_seen = 1;
      cov_req_open.delete();
      cov_snp_open.delete();
      cov_wb_line.delete();
      cov_wb_count.delete();
      cov_rdq_ack_due = '{default: '{default: 0}};
      cov_rdq_data_done = '{default: '{default: 0}};
    end else if (cov_rst_seen) begin
      cov_rst_seen = 0;
      cov_corner.sample(cov_released ? COV_RESET_AGAIN : COV_RESET_X);
      cov_released = 1;
    end

    // Before the first reset the node runs from its random initial state, so nothing counts.
    if (!cov_released) return;

    for (int k = 0; k < 4; k++) begin
      if (!rst_n) break;

      // requests
      if (env.vif[k].s_req_valid) begin
        req_flit_t r = req_unpack(env.vif[k].s_req_flit);
        cov_req_open[{2'(k), r.srcid, r.txnid}] = '{int'(r.opcode), r.addr};
        if (r.opcode == `CHX_OP_WRITE_BACK && !cov_wb_line.exists({2'(k), r.srcid, r.txnid})) begin
          cov_wb_line[{2'(k), r.srcid, r.txnid}] = r.addr;
          cov_wb_count[{r.srcid, r.addr}]++;
        end
      end
      if (env.obs[k].acc_valid) begin
        bit [13:0] key = {2'(k), env.obs[k].acc_agent, env.obs[k].acc_txnid};
        if (cov_req_open.exists(key)) begin
          cov_request.sample(cov_req_open[key].opcode,
                             cov_lookup(int'(env.obs[k].acc_agent), cov_req_open[key].line));
          cov_req_open.delete(key);
        end
      end

      // snoops and their answers
      if (env.vif[k].m_snp_valid) begin
        snp_flit_t s = snp_unpack(env.vif[k].m_snp_flit);
        for (int a = 0; a < 8; a++) begin
          if (!s.tgtvec[a]) continue;
          cov_snp_open[{2'(k), 4'(a), s.txnid}] = int'(s.opcode);
          if (s.opcode == `CHX_SNP_CLEAN_INV && cov_wb_count.exists({4'(a), s.addr}) &&
              cov_wb_count[{4'(a), s.addr}] > 0)
            cov_corner.sample(COV_BACKINV_WB_RACE);
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (env.vif[k].s_rsp_valid[lane]) begin
          rsp_flit_t r = rsp_unpack(env.vif[k].s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W]);
          if (r.opcode == `CHX_RSP_SNP_RESP || r.opcode == `CHX_RSP_SNP_RESP_FWDED)
            cov_snoop_answer(k, r.agent, r.txnid, cov_answer(r.opcode, r.state));
        end
      end
      if (env.vif[k].s_dat_valid) begin
        dat_flit_t d = dat_unpack(env.vif[k].s_dat_flit);
        if (d.opcode == `CHX_DAT_SNP_RESP_DATA) cov_snoop_answer(k, d.agent, d.txnid, COV_RESP_DATA);
      end

      // retries, grants and write-back completions
      if (env.vif[k].m_rsp_valid) begin
        rsp_flit_t r = rsp_unpack(env.vif[k].m_rsp_flit);
        bit [13:0] key = {2'(k), r.agent, r.txnid};
        if (r.opcode == `CHX_RSP_RETRY_ACK || r.opcode == `CHX_RSP_PCRD_GRANT)
          cov_credit.sample(int'(r.opcode), int'(r.pcrdtype));
        if (r.opcode == `CHX_RSP_COMP_DBID_RESP && cov_wb_line.exists(key)) begin
          cov_wb_count[{r.agent, cov_wb_line[key]}]--;
          cov_wb_line.delete(key);
        end
      end

      // fault table
      if (cov_ce[k]) cov_error.sample(0);
      if (cov_ue[k]) cov_error.sample(1);
      if (cov_index_err[k]) cov_error.sample(2);
      if (cov_axi_err[k]) cov_error.sample(cov_axi_err_write[k] ? 4 : 3);
      if (cov_proto_err[k]) begin
        cov_error.sample(5);
        cov_protocol.sample(int'(cov_proto_reason[k*3+:3]));
      end
      for (int c = 0; c < `CHX_CAUSE_W; c++)
        if (cov_cause[k*`CHX_CAUSE_W+c] && !cov_cause_q[k*`CHX_CAUSE_W+c]) cov_error.sample(8 + c);

      // injection tests in the cycle after they fired
      if (cov_fired[k*3+0]) cov_inject.sample(int'(cov_inj_array[k*4+:4]));
      if (cov_fired[k*3+1]) cov_inject.sample(16 + int'(cov_inj_cmp[k]));
      if (cov_fired[k*3+2]) cov_inject.sample(32 + int'(cov_inj_pipe[k*4+:4]));

      cov_memory.sample(env.mem[k].rd_out, env.mem[k].wr_out, int'(env.obs[k].rdq_count),
                        int'(env.obs[k].wbq_count));

      // line-data buffer lines
      if (env.obs[k].dbw_valid) cov_data_write_line.sample(int'(env.obs[k].dbw_line));
      if (env.obs[k].w_valid) cov_data_w_line.sample(int'(env.obs[k].w_line));

      // The command of the s_dat beat at the port in cycle p is at the core output in p+2.
      if (cov_merge[k] && cov_sdat_op_q2[k] == `CHX_DAT_SNP_RESP_DATA)
        cov_data_merge.sample(COV_MERGE_WRITE_FIRST);
      if (cov_merge[k] && (cov_sdat_op_q2[k] == `CHX_DAT_NCB_WR_DATA ||
                           cov_sdat_op_q2[k] == `CHX_DAT_CB_WR_DATA))
        cov_data_merge.sample(COV_MERGE_SNOOP_FIRST);
      if (cov_merge_q1[k] && cov_w_q2[k] && env.obs[k].w_valid) cov_data_merge.sample(COV_MERGE_W_WAITS);
      cov_sdat_op_q2[k] = cov_sdat_op_q1[k];
      cov_sdat_op_q1[k] = 3'd7;
      if (env.vif[k].s_dat_valid) begin
        dat_flit_t d = dat_unpack(env.vif[k].s_dat_flit);
        cov_sdat_op_q1[k] = d.opcode;
      end

      // line-data words
      if (cov_wce[k]) cov_data_error.sample(COV_WORD_CE);
      if (cov_wue[k])
        cov_data_error.sample(cov_word(0, cov_w_mismatch[k], cov_w_syndrome[k*`CHX_DCHK_W+:`CHX_DCHK_W]));
      if (cov_dce[k]) cov_data_error.sample(int'(cov_d_port[k*2+:2]) * 4 + COV_WORD_CE);
      if (cov_due[k])
        cov_data_error.sample(int'(cov_d_port[k*2+:2]) * 4 +
                              cov_word(0, cov_d_mismatch[k], cov_d_syndrome[k*`CHX_DCHK_W+:`CHX_DCHK_W]));

      // read-queue entries from the move to the entry's end, held once CompData beat 1 has left
      if (env.obs[k].move_valid && env.obs[k].move_rdq < `CHX_RDQ_DEPTH) begin
        cov_rdq_ack_due[k][env.obs[k].move_rdq] = env.obs[k].move_ack;
        cov_rdq_data_done[k][env.obs[k].move_rdq] = 0;
      end
      if (env.vif[k].m_dat_valid) begin
        dat_flit_t d = dat_unpack(env.vif[k].m_dat_flit);
        if (d.opcode == `CHX_DAT_COMP_DATA && d.beat && d.dbid >= `CHX_NUM_TRK &&
            d.dbid < `CHX_NUM_TRK + `CHX_RDQ_DEPTH)
          cov_rdq_data_done[k][d.dbid-`CHX_NUM_TRK] = 1;
      end
      if (env.obs[k].rdq_rel_valid && env.obs[k].rdq_rel_idx < `CHX_RDQ_DEPTH) begin
        cov_rdq_ack_due[k][env.obs[k].rdq_rel_idx] = 0;
        cov_rdq_data_done[k][env.obs[k].rdq_rel_idx] = 0;
      end
      if (env.obs[k].rdq_count == `CHX_RDQ_DEPTH) begin
        int held = 0;
        for (int e = 0; e < `CHX_RDQ_DEPTH; e++)
          held += int'(cov_rdq_ack_due[k][e] && cov_rdq_data_done[k][e]);
        cov_read_queue_full.sample(held);
      end

      // corner cases
      if (cov_victim_ce[k]) cov_corner.sample(COV_CE_ON_VICTIM);
      if (cov_divergence[k] && !cov_divergence_q[k] && cov_grant_q2[k])
        cov_corner.sample(COV_DIVERGE_AT_GRANT);
      if (cov_rd_en[k] && cov_rd_en_q2[k] && cov_rd_row_q2[k*10+:10] == cov_rd_row[k*10+:10])
        cov_corner.sample(COV_WRITE_READ2);
    end

    cov_grant_q2 = cov_grant_q1;
    cov_grant_q1 = cov_main_grant;
    cov_divergence_q = cov_divergence;
    cov_rd_en_q2 = cov_rd_en_q1;
    cov_rd_row_q2 = cov_rd_row_q1;
    cov_rd_en_q1 = cov_rd_en;
    cov_rd_row_q1 = cov_rd_row;
    cov_cause_q = cov_cause;
    cov_merge_q1 = cov_merge;
    cov_w_q2 = cov_w_q1;
    for (int k = 0; k < 4; k++) cov_w_q1[k] = env.obs[k].w_valid;
  endfunction

// Bound checker for chx_sf_pipe

`include "chx_defines.vh"
`include "chx_hsiao.vh"

module chx_sf_pipe_sva #(
    parameter TRK_W    = 6,
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             fenced,
    input logic                             iss_valid,
    input logic [          `CHX_PASS_W-1:0] iss_kind,
    input logic                             ram_wr_en,
    input logic [          `CHX_BANK_W-1:0] ram_wr_bank,
    input logic [         `CHX_INDEX_W-1:0] ram_wr_index,
    input logic [           `CHX_RAM_W-1:0] ram_wr_data,
    input logic                             d_look_valid,
    input logic [             NUM_WAYS-1:0] busy_ways,
    input logic                             ev_avail,
    input logic [                TRK_W-1:0] ev_idx,
    input logic                             d_valid,
    input logic [           `CHX_ACT_W-1:0] d_action,
    input logic [                WAY_W-1:0] d_way,
    input logic [           `CHX_REQ_W-1:0] d_req_reg,
    input logic                             d_way_valid,
    input logic [          `CHX_PLAN_W-1:0] d_plan,
    input logic                             d_ev_valid,
    input logic [                TRK_W-1:0] d_ev_trk,
    input logic                             d_snp_valid,
    input logic [           `CHX_SNP_W-1:0] d_snp_flit,
    input logic                             d_ar_valid,
    input logic                             ev_ecc_ce_valid,
    input logic                             ev_ecc_ue_valid,
    input logic                             d_valid_reg,
    input logic [          `CHX_PASS_W-1:0] d_kind_reg,
    input logic [             NUM_WAYS-1:0] d_ue_ways_reg,
    input logic                             d_hit_reg,
    input logic                             m_valid_reg,
    input logic [                SET_W-1:0] m_set,
    input logic                             wr_valid,
    input logic [  NUM_WAYS*`CHX_DIR_W-1:0] wr_entries,
    input logic [          `CHX_PLRU_W-1:0] wr_plru,
    input logic [  NUM_WAYS*`CHX_DIR_W-1:0] d_entries_reg,
    input logic [          `CHX_PLRU_W-1:0] d_plru_reg,
    input logic                             broadcast,
    input logic                             d_quar_reg,
    input logic                             quar_insert,
    input logic [                SET_W-1:0] d_set,
    input logic [      `CHX_QUAR_DEPTH-1:0] quar_valid,
    input logic [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    input logic                             ev_quar_overflow,
    input logic                             reb_clear,
    input logic                             reb_end
);

  localparam logic [`CHX_DIR_W-1:0] ROWS[`CHX_ECC_W] = '{
      `CHX_HSIAO_ROW0,
      `CHX_HSIAO_ROW1,
      `CHX_HSIAO_ROW2,
      `CHX_HSIAO_ROW3,
      `CHX_HSIAO_ROW4,
      `CHX_HSIAO_ROW5,
      `CHX_HSIAO_ROW6
  };

  logic [2:0] since_reset;
  logic       settled;

  assign settled = since_reset >= 3'd6;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (!settled) since_reset <= since_reset + 1'b1;
  end

  // fixed latency: decision four cycles and row write five cycles after issue
  a_decision_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled |-> d_valid_reg == $past(
      iss_valid, 4
  ));

  a_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled |-> ram_wr_en == $past(
      iss_valid, 5
  ));

  a_write_every_pass :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) wr_valid == d_valid_reg);

  a_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled && ram_wr_en |-> $past(
      iss_kind, 5
  ) == $past(
      d_kind_reg
  ));

  // adjacent passes never share a set, so M never needs the row D decides in the same cycle
  a_adjacent_sets :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) m_valid_reg && $past(
      m_valid_reg
  ) |-> m_set != $past(
      m_set
  ));

  // decisions
  a_action_legal :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_valid |-> d_action inside {`CHX_ACT_RUN, `CHX_ACT_CHAIN, `CHX_ACT_WAIT_WR,
                                   `CHX_ACT_WAIT_RD, `CHX_ACT_REPLAY, `CHX_ACT_ERROR});

  a_lookup_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) d_look_valid == d_valid);

  a_eviction :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_ev_valid |-> d_valid && d_action == `CHX_ACT_RUN && ev_avail && d_ev_trk == ev_idx
                     && d_way_valid && !busy_ways[d_way]);

  a_first_snoop :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_snp_valid |-> d_action == `CHX_ACT_RUN && d_plan[`CHX_PLAN_SNP1]
                      && d_snp_flit[`CHX_SNP_TGTVEC] == d_plan[`CHX_PLAN_SNP1_TGT]
                      && d_snp_flit[`CHX_SNP_TGTVEC] != '0);

  a_snoop_forward_fields :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_snp_valid && !(d_snp_flit[`CHX_SNP_OPCODE] inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD,
                                                         `CHX_SNP_ONCE_FWD})
      |-> d_snp_flit[`CHX_SNP_FWDID] == '0 && d_snp_flit[`CHX_SNP_FWDTXNID] == '0);

  a_first_read :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_ar_valid |-> d_action == `CHX_ACT_RUN && d_plan[`CHX_PLAN_MEMRD] && !d_snp_valid);

  a_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      broadcast && d_action == `CHX_ACT_RUN |-> !d_ar_valid && !d_way_valid);

  // pass outcomes and the previous cycle's table
  logic [NUM_WAYS*`CHX_DIR_W-1:0] bad_bits;
  logic                           run_action;
  logic                           ue_set_listed;
  logic                           row_kept;
  logic                           no_output;
  logic                           excl_failed;
  logic                           ue_found;
  logic                           ue_found_prev;
  logic [              SET_W-1:0] ue_set_prev;
  logic                           insert_full_prev;
  logic [    `CHX_QUAR_DEPTH-1:0] quar_valid_prev;

  assign bad_bits = bad_mask(d_ue_ways_reg);
  assign run_action = d_action == `CHX_ACT_RUN;
  assign ue_set_listed = in_table(ue_set_prev);
  assign row_kept = wr_entries == (d_entries_reg & ~bad_bits) && wr_plru == d_plru_reg;
  assign no_output = !d_snp_valid && !d_ar_valid && !d_ev_valid;
  assign excl_failed = d_valid && run_action && d_plan[`CHX_PLAN_ERR] == `CHX_ERR_EXFAIL;
  assign ue_found = d_valid_reg && d_kind_reg != `CHX_PASS_SWEEP && d_ue_ways_reg != '0;

  logic reb_end_prev;

  always_ff @(posedge clk) begin
    reb_end_prev     <= reb_end;
    ue_found_prev    <= ue_found;
    ue_set_prev      <= d_set;
    insert_full_prev <= quar_insert && &quar_valid;
    quar_valid_prev  <= quar_valid;
  end

  // quarantine: a miss in a quarantined set never reads memory, and the table holds each set once
  a_quarantine_no_read :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_ar_valid |-> d_hit_reg || (!d_quar_reg && d_ue_ways_reg == '0));

  a_quarantine_entered :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      settled && ue_found_prev && !reb_end_prev |-> ev_quar_overflow || ue_set_listed);

  a_quarantine_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      settled |-> ev_quar_overflow == insert_full_prev);

  a_quarantine_unique :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) !duplicate_sets);

  // a set leaves the table only when its rebuild ends
  a_quarantine_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      settled && !reb_end_prev |-> (quar_valid & quar_valid_prev) == quar_valid_prev);

  // a failed exclusive changes nothing, and an exclusive broadcast downgrades
  a_excl_fail :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      excl_failed |-> no_output && row_kept && !d_plan[`CHX_PLAN_MEMWR]
                      && !d_plan[`CHX_PLAN_MON_SET] && !d_plan[`CHX_PLAN_MON_CLR]);

  a_excl_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_snp_valid && broadcast && d_req_reg[`CHX_REQ_EXCL]
      |-> d_snp_flit[`CHX_SNP_OPCODE] != `CHX_SNP_ONCE_FWD);

  // a scrub pass decides nothing and writes back the corrected row
  a_scrub_no_decision :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_valid_reg && d_kind_reg == `CHX_PASS_SCRUB |-> !d_valid && no_output &&
      (row_kept || reb_clear));

  // the scrub pass that ends a rebuild writes the set all-invalid
  a_rebuild_clear_row :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      reb_clear |-> d_kind_reg == `CHX_PASS_SCRUB && wr_entries == '0 && wr_plru == '0);

  logic duplicate_sets;
  always_comb begin
    duplicate_sets = 1'b0;
    for (int first = 0; first < `CHX_QUAR_DEPTH; first++) begin
      for (int second = first + 1; second < `CHX_QUAR_DEPTH; second++) begin
        if (quar_valid[first] && quar_valid[second]
            && quar_set[first*SET_W+:SET_W] == quar_set[second*SET_W+:SET_W]) begin
          duplicate_sets = 1'b1;
        end
      end
    end
  end

  function automatic logic in_table(input logic [SET_W-1:0] set);
    in_table = 1'b0;
    for (int entry = 0; entry < `CHX_QUAR_DEPTH; entry++) begin
      if (quar_valid[entry] && quar_set[entry*SET_W+:SET_W] == set) in_table = 1'b1;
    end
  endfunction

  // bad ways and sweep rows are written invalid
  a_bad_ways_invalid :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) d_valid_reg |-> (wr_entries & bad_mask(
      d_ue_ways_reg
  )) == '0);

  a_sweep_row_clear :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      d_valid_reg && d_kind_reg == `CHX_PASS_SWEEP |-> wr_entries == '0);

  // row word: good check bits and the set index in every macro word
  logic [`CHX_ROW_W-1:0] row;
  logic                  row_good;
  logic [`CHX_SET_W-1:0] wr_set;

  assign row = {
    ram_wr_data[`CHX_RAM_M2_ROW], ram_wr_data[`CHX_RAM_M1_ROW], ram_wr_data[`CHX_RAM_M0_ROW]
  };
  assign wr_set = {ram_wr_index, ram_wr_bank};

  always_comb begin
    row_good = (^row[`CHX_ROW_PLRU_PAR:`CHX_ROW_PLRU_PAR-`CHX_PLRU_W]) == 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      for (int check = 0; check < `CHX_ECC_W; check++) begin
        if ((^(row[way*`CHX_CW_W+:`CHX_DIR_W] & ROWS[check]))
            != row[way*`CHX_CW_W+`CHX_DIR_W+check]) begin
          row_good = 1'b0;
        end
      end
    end
  end

  a_row_check_bits :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) ram_wr_en |-> row_good);

  a_row_set_copies :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      ram_wr_en |-> ram_wr_data[`CHX_RAM_M0_SET] == wr_set
                    && ram_wr_data[`CHX_RAM_M1_SET] == wr_set
                    && ram_wr_data[`CHX_RAM_M2_SET] == wr_set
                    && ram_wr_data[`CHX_RAM_M2_SPARE] == '0);

  function automatic logic [NUM_WAYS*`CHX_DIR_W-1:0] bad_mask(input logic [NUM_WAYS-1:0] ways);
    for (int way = 0; way < NUM_WAYS; way++) begin
      bad_mask[way*`CHX_DIR_W+:`CHX_DIR_W] = {`CHX_DIR_W{ways[way]}};
    end
  endfunction

endmodule

bind chx_sf_pipe chx_sf_pipe_sva #(
    .TRK_W   (TRK_W),
    .SET_W   (SET_W),
    .NUM_WAYS(NUM_WAYS),
    .WAY_W   (WAY_W)
) u_sf_pipe_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .fenced          (1'b0),
    .iss_valid       (iss_valid),
    .iss_kind        (iss_kind),
    .ram_wr_en       (ram_wr_en),
    .ram_wr_bank     (ram_wr_bank),
    .ram_wr_index    (ram_wr_index),
    .ram_wr_data     (ram_wr_data),
    .d_look_valid    (d_look_valid),
    .busy_ways       (busy_ways),
    .ev_avail        (ev_avail),
    .ev_idx          (ev_idx),
    .d_valid         (d_valid),
    .d_action        (d_action),
    .d_way           (d_way),
    .d_req_reg       (d_req_reg),
    .d_way_valid     (d_way_valid),
    .d_plan          (d_plan),
    .d_ev_valid      (d_ev_valid),
    .d_ev_trk        (d_ev_trk),
    .d_snp_valid     (d_snp_valid),
    .d_snp_flit      (d_snp_flit),
    .d_ar_valid      (d_ar_valid),
    .ev_ecc_ce_valid (ev_ecc_ce_valid),
    .ev_ecc_ue_valid (ev_ecc_ue_valid),
    .d_valid_reg     (d_valid_reg),
    .d_kind_reg      (d_kind_reg),
    .d_ue_ways_reg   (d_ue_ways_reg),
    .d_hit_reg       (d_hit_reg),
    .m_valid_reg     (m_valid_reg),
    .m_set           (m_set),
    .wr_valid        (wr_valid),
    .wr_entries      (wr_entries),
    .wr_plru         (wr_plru),
    .d_entries_reg   (d_entries_reg),
    .d_plru_reg      (d_plru_reg),
    .broadcast       (broadcast),
    .d_quar_reg      (d_quar_reg),
    .quar_insert     (quar_insert),
    .d_set           (d_set),
    .quar_valid      (quar_valid),
    .quar_set        (quar_set),
    .ev_quar_overflow(ev_quar_overflow),
    .reb_clear       (reb_clear),
    .reb_end         (reb_end)
);

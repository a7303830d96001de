// Unit test of chx_snoop and chx_axi_mgr behind a model of the shell, the agents and memory

`include "chx_defines.vh"

module tb_snpaxi;

  localparam int NumTrk = `CHX_NUM_TRK;
  localparam int TrkW = 6;
  localparam int ReadTrackers = NumTrk / 2;
  localparam int RdqDepth = `CHX_RDQ_DEPTH;
  localparam int RdqW = `CHX_RDQ_W;
  localparam int ArBufDepth = `CHX_AR_BUF_DEPTH;
  localparam int AwBufDepth = `CHX_AW_BUF_DEPTH;
  localparam int WBufDepth = `CHX_W_BUF_DEPTH;
  localparam int RspDepth = `CHX_RSP_DEPTH;
  localparam int DatDepth = `CHX_DAT_DEPTH;

  typedef logic [`CHX_LINE_W-1:0] line_t;
  typedef logic [`CHX_DATA_W-1:0] beat_t;
  typedef logic [`CHX_BE_W-1:0] strb_t;

  // ------------------------------------------------------------------
  // clock, reset and DUT signals

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                       rst_n;
  logic                       sweep_done;
  logic [                1:0] s_rsp_valid;
  logic [   2*`CHX_RSP_W-1:0] s_rsp_flit;
  logic [                1:0] s_rsp_crd;
  logic                       s_dat_valid;
  logic [    `CHX_DATH_W-1:0] s_dat_flit;
  logic                       s_dat_crd;
  logic                       m_snp_valid;
  logic [     `CHX_SNP_W-1:0] m_snp_flit;
  logic                       m_snp_crd;
  logic                       m_rsp_valid;
  logic [     `CHX_RSP_W-1:0] m_rsp_flit;
  logic                       m_rsp_crd;
  logic                       m_dat_valid;
  logic [    `CHX_DATH_W-1:0] m_dat_flit;
  logic [     `CHX_RDF_W+1:0] m_dat_slot;
  logic [    `CHX_LINE_W-1:0] m_dat_addr;
  logic                       m_dat_crd;
  logic                       d_snp_valid;
  logic [     `CHX_SNP_W-1:0] d_snp_flit;
  logic                       iss_snp_rsv;
  logic                       snp_room;
  logic                       snp_age_hold;
  logic                       trk_snp_valid;
  logic [     `CHX_SNP_W-1:0] trk_snp_flit;
  logic                       trk_snp_ready;
  logic                       trk_rsp_valid;
  logic [     `CHX_RSP_W-1:0] trk_rsp_flit;
  logic                       trk_rsp_ready;
  logic                       ing_rsp_valid;
  logic [     `CHX_RSP_W-1:0] ing_rsp_flit;
  logic                       ing_rsp_ready;
  logic                       slot_wr_valid;
  logic                       slot_wr_snoop;
  logic                       slot_clr_valid;
  logic [           TrkW-1:0] slot_clr_trk;
  logic [    `CHX_LINE_W-1:0] slot_wr_addr;
  logic [         NumTrk-1:0] trk_alloc;
  logic [           TrkW-1:0] slot_rd_trk;
  logic [    2*`CHX_BE_W-1:0] slot_rd_mask;
  logic [           TrkW-1:0] map_trk;
  logic [     `CHX_DBL_W-1:0] map_trk_line;
  logic [                1:0] map_trk_gen;
  logic [     `CHX_WBQ_W-1:0] map_wbq;
  logic [     `CHX_DBL_W-1:0] map_wbq_line;
  logic [                1:0] map_wbq_gen;
  logic                       map_wbq_ready;
  logic                       merge_hold;
  logic                       wr_move_valid;
  logic [           TrkW-1:0] wr_move_trk;
  logic [     `CHX_WBQ_W-1:0] wr_move_wbq;
  logic                       dbw_valid;
  logic [     `CHX_DBL_W-1:0] dbw_line;
  logic                       dbw_beat;
  logic [                1:0] dbw_gen;
  logic [      `CHX_BE_W-1:0] dbw_take;
  logic [  `CHX_DB_WORDS-1:0] dbw_merge;
  logic [    `CHX_LINE_W-1:0] dbw_addr;
  logic [           RdqW-1:0] info_rdq;
  logic [    `CHX_LINE_W-1:0] info_line;
  logic [   `CHX_AGENT_W-1:0] info_agent;
  logic [   `CHX_TXNID_W-1:0] info_txnid;
  logic [      `CHX_ST_W-1:0] info_state;
  logic                       rdf_valid;
  logic [           RdqW-1:0] rdf_rdq;
  logic                       rdf_beat;
  logic [     `CHX_RDF_W+1:0] rdf_slot;
  logic                       rdf_err;
  logic                       rdf_pop;
  logic [                1:0] ev_rsp_valid;
  logic [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid;
  logic [2*`CHX_RSP_OP_W-1:0] ev_rsp_op;
  logic [    2*`CHX_ST_W-1:0] ev_rsp_state;
  logic [   2*`CHX_ERR_W-1:0] ev_rsp_err;
  logic                       ev_cdat_valid;
  logic [           RdqW-1:0] ev_cdat_rdq;
  logic                       rd_move_valid;
  logic [           TrkW-1:0] rd_move_trk;
  logic [           RdqW-1:0] rd_move_idx;
  logic                       ev_move_valid;
  logic                       rdq_end_valid;
  logic [           RdqW-1:0] rdq_end_idx;
  logic                       rdq_hit;
  logic [           RdqW-1:0] rdq_idx;
  logic                       rdq_rel_valid;
  logic [           RdqW-1:0] rdq_rel_idx;
  logic [             RdqW:0] rdq_count;
  logic [    `CHX_LINE_W-1:0] d_look_line;
  logic                       wbq_hit;
  logic [     `CHX_WBQ_W-1:0] wbq_idx;
  logic                       d_ar_valid;
  logic [           TrkW-1:0] d_ar_trk;
  logic [    `CHX_LINE_W-1:0] d_ar_line;
  logic                       iss_rd_rsv;
  logic                       rd_room;
  logic                       rd_age_hold;
  logic                       trk_rd_valid;
  logic [           TrkW-1:0] trk_rd_trk;
  logic [    `CHX_LINE_W-1:0] trk_rd_line;
  logic                       trk_rd_ready;
  logic                       trk_wr_valid;
  logic [           TrkW-1:0] trk_wr_trk;
  logic [    `CHX_LINE_W-1:0] trk_wr_line;
  logic                       trk_wr_ready;
  logic                       ev_wrq_valid;
  logic [           TrkW-1:0] ev_wrq_trk;
  logic                       wbq_rel_valid;
  logic [     `CHX_WBQ_W-1:0] wbq_rel_idx;
  logic                       ar_valid;
  logic [    `CHX_ARID_W-1:0] ar_id;
  logic [    `CHX_LINE_W-1:0] ar_line;
  logic                       ar_crd;
  logic                       aw_valid;
  logic [    `CHX_AWID_W-1:0] aw_id;
  logic [    `CHX_LINE_W-1:0] aw_line;
  logic                       aw_crd;
  logic                       w_valid;
  logic [     `CHX_DBL_W-1:0] w_line;
  logic                       w_beat;
  logic [                1:0] w_gen;
  logic [    `CHX_LINE_W-1:0] w_addr;
  logic [      `CHX_BE_W-1:0] w_strb;
  logic                       w_last;
  logic                       w_crd;
  logic                       rready;
  logic                       r_event;
  logic [    `CHX_ARID_W-1:0] r_id;
  logic [                1:0] r_resp;
  logic                       r_last;
  logic                       bready;
  logic                       b_event;
  logic [    `CHX_AWID_W-1:0] b_id;
  logic [                1:0] b_resp;
  logic                       ev_axi_err_valid;
  logic                       ev_axi_err_write;
  logic [    `CHX_ARID_W-1:0] ev_axi_err_id;
  logic [                1:0] ev_axi_err_resp;

  chx_snoop #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_snoop (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_done    (sweep_done),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_flit    (s_rsp_flit),
      .s_rsp_crd     (s_rsp_crd),
      .s_dat_valid   (s_dat_valid),
      .s_dat_flit    (s_dat_flit),
      .s_dat_crd     (s_dat_crd),
      .m_snp_valid   (m_snp_valid),
      .m_snp_flit    (m_snp_flit),
      .m_snp_crd     (m_snp_crd),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_flit    (m_rsp_flit),
      .m_rsp_crd     (m_rsp_crd),
      .m_dat_valid   (m_dat_valid),
      .m_dat_flit    (m_dat_flit),
      .m_dat_slot    (m_dat_slot),
      .m_dat_addr    (m_dat_addr),
      .m_dat_crd     (m_dat_crd),
      .d_snp_valid   (d_snp_valid),
      .d_snp_flit    (d_snp_flit),
      .iss_snp_rsv   (iss_snp_rsv),
      .snp_room      (snp_room),
      .snp_age_hold  (snp_age_hold),
      .trk_snp_valid (trk_snp_valid),
      .trk_snp_flit  (trk_snp_flit),
      .trk_snp_ready (trk_snp_ready),
      .trk_rsp_valid (trk_rsp_valid),
      .trk_rsp_flit  (trk_rsp_flit),
      .trk_rsp_ready (trk_rsp_ready),
      .ing_rsp_valid (ing_rsp_valid),
      .ing_rsp_flit  (ing_rsp_flit),
      .ing_rsp_ready (ing_rsp_ready),
      .slot_wr_valid (slot_wr_valid),
      .slot_wr_snoop (slot_wr_snoop),
      .slot_clr_valid(slot_clr_valid),
      .slot_wr_addr  (slot_wr_addr),
      .slot_clr_trk  (slot_clr_trk),
      .slot_rd_trk   (slot_rd_trk),
      .slot_rd_mask  (slot_rd_mask),
      .map_trk       (map_trk),
      .map_line      (map_trk_line),
      .map_gen       (map_trk_gen),
      .dbw_valid     (dbw_valid),
      .dbw_line      (dbw_line),
      .dbw_beat      (dbw_beat),
      .dbw_gen       (dbw_gen),
      .dbw_take      (dbw_take),
      .dbw_merge     (dbw_merge),
      .dbw_addr      (dbw_addr),
      .merge_hold    (merge_hold),
      .info_rdq      (info_rdq),
      .info_line     (info_line),
      .info_agent    (info_agent),
      .info_txnid    (info_txnid),
      .info_state    (info_state),
      .rdf_valid     (rdf_valid),
      .rdf_rdq       (rdf_rdq),
      .rdf_beat      (rdf_beat),
      .rdf_slot      (rdf_slot),
      .rdf_err       (rdf_err),
      .rdf_pop       (rdf_pop),
      .ev_rsp_valid  (ev_rsp_valid),
      .ev_rsp_hid    (ev_rsp_hid),
      .ev_rsp_op     (ev_rsp_op),
      .ev_rsp_state  (ev_rsp_state),
      .ev_rsp_err    (ev_rsp_err),
      .ev_cdat_valid (ev_cdat_valid),
      .ev_cdat_rdq   (ev_cdat_rdq)
  );

  chx_axi_mgr #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_axi_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .d_look_line     (d_look_line),
      .d_look_set      ('0),
      .wbq_hit         (wbq_hit),
      .wbq_idx         (wbq_idx),
      .wbq_ways        (),
      .rdq_hit         (rdq_hit),
      .rdq_idx         (rdq_idx),
      .rdq_ways        (),
      .reb_set         ('0),
      .rdq_reb_busy    (),
      .wbq_reb_busy    (),
      .d_ar_valid      (d_ar_valid),
      .d_ar_trk        (d_ar_trk),
      .d_ar_rec        (rec_of(d_ar_trk, d_ar_line)),
      .iss_rd_rsv      (iss_rd_rsv),
      .m_rd_unneeded   (1'b0),
      .rd_room         (rd_room),
      .rd_age_hold     (rd_age_hold),
      .trk_rd_valid    (trk_rd_valid),
      .trk_rd_trk      (trk_rd_trk),
      .trk_rd_rec      (rec_of(trk_rd_trk, trk_rd_line)),
      .trk_rd_ready    (trk_rd_ready),
      .trk_wr_valid    (trk_wr_valid),
      .trk_wr_trk      (trk_wr_trk),
      .trk_wr_line     (trk_wr_line),
      .trk_wr_way      (4'd0),
      .trk_wr_way_valid(1'b0),
      .trk_wr_ready    (trk_wr_ready),
      .slot_rd_trk     (slot_rd_trk),
      .slot_rd_mask    (slot_rd_mask),
      .wr_move_valid   (wr_move_valid),
      .wr_move_trk     (wr_move_trk),
      .wr_move_wbq     (wr_move_wbq),
      .wbq_map_idx     (map_wbq),
      .wbq_map_line    (map_wbq_line),
      .wbq_map_gen     (map_wbq_gen),
      .wbq_map_ready   (map_wbq_ready),
      .merge_hold      (merge_hold),
      .ev_wrq_valid    (ev_wrq_valid),
      .ev_wrq_trk      (ev_wrq_trk),
      .wbq_rel_valid   (wbq_rel_valid),
      .wbq_rel_idx     (wbq_rel_idx),
      .wbq_count       (),
      .wid_count       (),
      .rd_move_valid   (rd_move_valid),
      .rd_move_trk     (rd_move_trk),
      .rd_move_idx     (rd_move_idx),
      .rd_move_ack     (1'b0),
      .ev_move_valid   (ev_move_valid),
      .ev_move_trk     (),
      .ev_move_rdq     (),
      .ev_move_agent   (),
      .ev_move_txnid   (),
      .ev_move_ack     (),
      .info_rdq        (info_rdq),
      .info_line       (info_line),
      .info_agent      (info_agent),
      .info_txnid      (info_txnid),
      .info_state      (info_state),
      .ev_cdat_valid   (ev_cdat_valid),
      .ev_cdat_rdq     (ev_cdat_rdq),
      .rdq_rsp_valid   (2'b00),
      .rdq_rsp_hid     ('0),
      .rdq_rsp_op      ('0),
      .rdq_rsp_agent   ('0),
      .rdq_rsp_taken   (),
      .rdq_rsp_misfit  (),
      .rdq_end_valid   (rdq_end_valid),
      .rdq_end_idx     (rdq_end_idx),
      .rdq_rel_valid   (rdq_rel_valid),
      .rdq_rel_idx     (rdq_rel_idx),
      .rdq_count       (rdq_count),
      .rid_count       (),
      .rdf_valid       (rdf_valid),
      .rdf_rdq         (rdf_rdq),
      .rdf_beat        (rdf_beat),
      .rdf_slot        (rdf_slot),
      .rdf_err         (rdf_err),
      .rdf_pop         (rdf_pop),
      .ar_valid        (ar_valid),
      .ar_id           (ar_id),
      .ar_line         (ar_line),
      .ar_crd          (ar_crd),
      .aw_valid        (aw_valid),
      .aw_id           (aw_id),
      .aw_line         (aw_line),
      .aw_crd          (aw_crd),
      .w_valid         (w_valid),
      .w_line          (w_line),
      .w_beat          (w_beat),
      .w_gen           (w_gen),
      .w_strb          (w_strb),
      .w_last          (w_last),
      .w_addr          (w_addr),
      .w_crd           (w_crd),
      .rready          (rready),
      .r_event         (r_event),
      .r_id            (r_id),
      .r_resp          (r_resp),
      .r_last          (r_last),
      .bready          (bready),
      .b_event         (b_event),
      .b_id            (b_id),
      .b_resp          (b_resp),
      .ev_axi_err_valid(ev_axi_err_valid),
      .ev_axi_err_write(ev_axi_err_write),
      .ev_axi_err_id   (ev_axi_err_id),
      .ev_axi_err_resp (ev_axi_err_resp)
  );

  // tracker fields for CompData, a fixed function of the tracker index
  // generation and lap order 00 01 11 10
  function automatic bit [1:0] gray_next(bit [1:0] count);
    return {count[0], !count[1]};
  endfunction

  function automatic logic [`CHX_AGENT_W-1:0] agent_of(int trk);
    return 4'(trk % 12);
  endfunction

  function automatic logic [`CHX_TXNID_W-1:0] txnid_of(int trk);
    return 8'((trk * 37 + 11) % 256);
  endfunction

  function automatic logic [`CHX_ST_W-1:0] state_of(int trk);
    return 3'(trk % 5);
  endfunction

  // Reads in this test need no CompAck, so every queue entry ends at its CompData.
  function automatic logic [`CHX_MV_W-1:0] rec_of(logic [TrkW-1:0] trk, line_t line);
    logic [`CHX_MV_W-1:0] rec;
    rec = '0;
    rec[`CHX_MV_LINE] = line;
    rec[`CHX_MV_AGENT] = agent_of(int'(trk));
    rec[`CHX_MV_TXNID] = txnid_of(int'(trk));
    rec[`CHX_MV_STATE] = state_of(int'(trk));
    return rec;
  endfunction

  // ------------------------------------------------------------------
  // A second copy sees every input two cycles late, as the shadow core does. Its outputs must
  // match the first copy's outputs two cycles later from the first reset on, whatever the flops
  // held before it.

  logic rst_n_shadow;
  logic sweep_done_shadow;
  logic [2-1:0] s_rsp_valid_shadow;
  logic [2*`CHX_RSP_W-1:0] s_rsp_flit_shadow;
  logic s_dat_valid_shadow;
  logic [`CHX_DATH_W-1:0] s_dat_flit_shadow;
  logic m_snp_crd_shadow;
  logic m_rsp_crd_shadow;
  logic m_dat_crd_shadow;
  logic d_snp_valid_shadow;
  logic [`CHX_SNP_W-1:0] d_snp_flit_shadow;
  logic trk_snp_valid_shadow;
  logic [`CHX_SNP_W-1:0] trk_snp_flit_shadow;
  logic trk_rsp_valid_shadow;
  logic [`CHX_RSP_W-1:0] trk_rsp_flit_shadow;
  logic ing_rsp_valid_shadow;
  logic [`CHX_RSP_W-1:0] ing_rsp_flit_shadow;
  logic slot_wr_valid_shadow;
  logic slot_wr_snoop_shadow;
  logic slot_clr_valid_shadow;
  logic [TrkW-1:0] slot_clr_trk_shadow;
  logic [`CHX_LINE_W-1:0] d_look_line_shadow;
  logic d_ar_valid_shadow;
  logic [TrkW-1:0] d_ar_trk_shadow;
  logic [`CHX_LINE_W-1:0] d_ar_line_shadow;
  logic trk_rd_valid_shadow;
  logic [TrkW-1:0] trk_rd_trk_shadow;
  logic [`CHX_LINE_W-1:0] trk_rd_line_shadow;
  logic trk_wr_valid_shadow;
  logic [TrkW-1:0] trk_wr_trk_shadow;
  logic [`CHX_LINE_W-1:0] trk_wr_line_shadow;
  logic ar_crd_shadow;
  logic aw_crd_shadow;
  logic w_crd_shadow;
  logic r_event_shadow;
  logic [`CHX_ARID_W-1:0] r_id_shadow;
  logic [2-1:0] r_resp_shadow;
  logic r_last_shadow;
  logic b_event_shadow;
  logic [`CHX_AWID_W-1:0] b_id_shadow;
  logic [2-1:0] b_resp_shadow;
  logic [2-1:0] s_rsp_crd_shadow;
  logic s_dat_crd_shadow;
  logic m_snp_valid_shadow;
  logic [`CHX_SNP_W-1:0] m_snp_flit_shadow;
  logic m_rsp_valid_shadow;
  logic [`CHX_RSP_W-1:0] m_rsp_flit_shadow;
  logic m_dat_valid_shadow;
  logic [`CHX_DATH_W-1:0] m_dat_flit_shadow;
  logic [`CHX_RDF_W+1:0] m_dat_slot_shadow;
  logic [`CHX_LINE_W-1:0] m_dat_addr_shadow;
  logic ar_valid_shadow;
  logic [`CHX_ARID_W-1:0] ar_id_shadow;
  logic [`CHX_LINE_W-1:0] ar_line_shadow;
  logic aw_valid_shadow;
  logic [`CHX_AWID_W-1:0] aw_id_shadow;
  logic [`CHX_LINE_W-1:0] aw_line_shadow;
  logic w_valid_shadow;
  logic [`CHX_DBL_W-1:0] w_line_shadow;
  logic w_beat_shadow;
  logic [1:0] w_gen_shadow;
  logic [`CHX_LINE_W-1:0] w_addr_shadow;
  logic dbw_valid_shadow;
  logic [`CHX_DBL_W-1:0] dbw_line_shadow;
  logic dbw_beat_shadow;
  logic [1:0] dbw_gen_shadow;
  logic [`CHX_BE_W-1:0] dbw_take_shadow;
  logic [`CHX_DB_WORDS-1:0] dbw_merge_shadow;
  logic [`CHX_LINE_W-1:0] dbw_addr_shadow;
  logic [`CHX_LINE_W-1:0] slot_wr_addr_shadow;
  logic [NumTrk-1:0] trk_alloc_shadow;
  logic [TrkW-1:0] map_trk_shadow;
  logic [`CHX_DBL_W-1:0] map_trk_line_shadow;
  logic [1:0] map_trk_gen_shadow;
  logic [`CHX_WBQ_W-1:0] map_wbq_shadow;
  logic [`CHX_DBL_W-1:0] map_wbq_line_shadow;
  logic [1:0] map_wbq_gen_shadow;
  logic map_wbq_ready_shadow;
  logic merge_hold_shadow;
  logic wr_move_valid_shadow;
  logic [TrkW-1:0] wr_move_trk_shadow;
  logic [`CHX_WBQ_W-1:0] wr_move_wbq_shadow;
  logic [`CHX_LINE_W-1:0] info_line_shadow;
  logic [`CHX_BE_W-1:0] w_strb_shadow;
  logic w_last_shadow;
  logic rready_shadow;
  logic bready_shadow;
  logic ev_axi_err_valid_shadow;
  logic ev_axi_err_write_shadow;
  logic [`CHX_ARID_W-1:0] ev_axi_err_id_shadow;
  logic [2-1:0] ev_axi_err_resp_shadow;
  logic iss_snp_rsv_shadow;
  logic snp_room_shadow;
  logic snp_age_hold_shadow;
  logic iss_rd_rsv_shadow;
  logic rd_room_shadow;
  logic rd_age_hold_shadow;
  logic [RdqW-1:0] info_rdq_shadow;
  logic [`CHX_AGENT_W-1:0] info_agent_shadow;
  logic [`CHX_TXNID_W-1:0] info_txnid_shadow;
  logic [`CHX_ST_W-1:0] info_state_shadow;
  logic [TrkW-1:0] slot_rd_trk_shadow;
  logic [2*`CHX_BE_W-1:0] slot_rd_mask_shadow;
  logic rdf_valid_shadow;
  logic [RdqW-1:0] rdf_rdq_shadow;
  logic rdf_beat_shadow;
  logic [`CHX_RDF_W+1:0] rdf_slot_shadow;
  logic rdf_err_shadow;
  logic rdf_pop_shadow;
  logic ev_cdat_valid_shadow;
  logic [RdqW-1:0] ev_cdat_rdq_shadow;

  localparam int InputW = $bits(
      {
        rst_n,
        sweep_done,
        s_rsp_valid,
        s_rsp_flit,
        s_dat_valid,
        s_dat_flit,
        m_snp_crd,
        m_rsp_crd,
        m_dat_crd,
        iss_snp_rsv,
        iss_rd_rsv,
        d_snp_valid,
        d_snp_flit,
        trk_snp_valid,
        trk_snp_flit,
        trk_rsp_valid,
        trk_rsp_flit,
        ing_rsp_valid,
        ing_rsp_flit,
        slot_wr_valid,
        slot_wr_snoop,
        slot_wr_addr,
        trk_alloc,
        slot_clr_valid,
        slot_clr_trk,
        d_look_line,
        d_ar_valid,
        d_ar_trk,
        d_ar_line,
        trk_rd_valid,
        trk_rd_trk,
        trk_rd_line,
        trk_wr_valid,
        trk_wr_trk,
        trk_wr_line,
        ar_crd,
        aw_crd,
        w_crd,
        r_event,
        r_id,
        r_resp,
        r_last,
        b_event,
        b_id,
        b_resp
      }
  );
  localparam int OutputW = $bits(
      {
        s_rsp_crd,
        s_dat_crd,
        m_snp_valid,
        m_snp_flit,
        m_rsp_valid,
        m_rsp_flit,
        m_dat_valid,
        m_dat_flit,
        m_dat_slot,
        m_dat_addr,
        ar_valid,
        ar_id,
        ar_line,
        aw_valid,
        aw_id,
        aw_line,
        w_valid,
        w_line,
        w_beat,
        w_gen,
        w_strb,
        w_last,
        w_addr,
        dbw_valid,
        dbw_line,
        dbw_beat,
        dbw_gen,
        dbw_take,
        dbw_merge,
        dbw_addr,
        rready,
        bready,
        ev_axi_err_valid,
        ev_axi_err_write,
        ev_axi_err_id,
        ev_axi_err_resp,
        snp_room,
        snp_age_hold,
        rd_room,
        rd_age_hold
      }
  );

  logic [InputW-1:0] input_delay[2];
  logic [OutputW-1:0] output_delay[2];
  bit shadow_compare = 0;

  // The delay lines start from random values, so the shadow is held in reset until they are full.
  logic rst_n_delayed;
  int delay_filled = 0;

  always @(posedge clk) if (delay_filled < 2) delay_filled <= delay_filled + 1;
  assign rst_n_shadow = rst_n_delayed && delay_filled == 2;

  always @(posedge clk) begin
    input_delay[0] <= {
      rst_n,
      sweep_done,
      s_rsp_valid,
      s_rsp_flit,
      s_dat_valid,
      s_dat_flit,
      m_snp_crd,
      m_rsp_crd,
      m_dat_crd,
      iss_snp_rsv,
      iss_rd_rsv,
      d_snp_valid,
      d_snp_flit,
      trk_snp_valid,
      trk_snp_flit,
      trk_rsp_valid,
      trk_rsp_flit,
      ing_rsp_valid,
      ing_rsp_flit,
      slot_wr_valid,
      slot_wr_snoop,
      slot_wr_addr,
      trk_alloc,
      slot_clr_valid,
      slot_clr_trk,
      d_look_line,
      d_ar_valid,
      d_ar_trk,
      d_ar_line,
      trk_rd_valid,
      trk_rd_trk,
      trk_rd_line,
      trk_wr_valid,
      trk_wr_trk,
      trk_wr_line,
      ar_crd,
      aw_crd,
      w_crd,
      r_event,
      r_id,
      r_resp,
      r_last,
      b_event,
      b_id,
      b_resp
    };
    input_delay[1] <= input_delay[0];
    output_delay[0] <= {
      s_rsp_crd,
      s_dat_crd,
      m_snp_valid,
      m_snp_flit,
      m_rsp_valid,
      m_rsp_flit,
      m_dat_valid,
      m_dat_flit,
      m_dat_slot,
      m_dat_addr,
      ar_valid,
      ar_id,
      ar_line,
      aw_valid,
      aw_id,
      aw_line,
      w_valid,
      w_line,
      w_beat,
      w_gen,
      w_strb,
      w_last,
      w_addr,
      dbw_valid,
      dbw_line,
      dbw_beat,
      dbw_gen,
      dbw_take,
      dbw_merge,
      dbw_addr,
      rready,
      bready,
      ev_axi_err_valid,
      ev_axi_err_write,
      ev_axi_err_id,
      ev_axi_err_resp,
      snp_room,
      snp_age_hold,
      rd_room,
      rd_age_hold
    };
    output_delay[1] <= output_delay[0];
  end

  assign {rst_n_delayed, sweep_done_shadow, s_rsp_valid_shadow, s_rsp_flit_shadow, s_dat_valid_shadow, s_dat_flit_shadow, m_snp_crd_shadow, m_rsp_crd_shadow, m_dat_crd_shadow, iss_snp_rsv_shadow, iss_rd_rsv_shadow, d_snp_valid_shadow, d_snp_flit_shadow, trk_snp_valid_shadow, trk_snp_flit_shadow, trk_rsp_valid_shadow, trk_rsp_flit_shadow, ing_rsp_valid_shadow, ing_rsp_flit_shadow, slot_wr_valid_shadow, slot_wr_snoop_shadow, slot_wr_addr_shadow, trk_alloc_shadow, slot_clr_valid_shadow, slot_clr_trk_shadow, d_look_line_shadow, d_ar_valid_shadow, d_ar_trk_shadow, d_ar_line_shadow, trk_rd_valid_shadow, trk_rd_trk_shadow, trk_rd_line_shadow, trk_wr_valid_shadow, trk_wr_trk_shadow, trk_wr_line_shadow, ar_crd_shadow, aw_crd_shadow, w_crd_shadow, r_event_shadow, r_id_shadow, r_resp_shadow, r_last_shadow, b_event_shadow, b_id_shadow, b_resp_shadow} = input_delay[1];

  always @(posedge clk) begin
    if (!rst_n_shadow) shadow_compare <= 1'b1;
    if (shadow_compare && rst_n_shadow) begin
      check(
          output_delay[1] == {s_rsp_crd_shadow, s_dat_crd_shadow, m_snp_valid_shadow, m_snp_flit_shadow, m_rsp_valid_shadow, m_rsp_flit_shadow, m_dat_valid_shadow, m_dat_flit_shadow, m_dat_slot_shadow, m_dat_addr_shadow, ar_valid_shadow, ar_id_shadow, ar_line_shadow, aw_valid_shadow, aw_id_shadow, aw_line_shadow, w_valid_shadow, w_line_shadow, w_beat_shadow, w_gen_shadow, w_strb_shadow, w_last_shadow, w_addr_shadow, dbw_valid_shadow, dbw_line_shadow, dbw_beat_shadow, dbw_gen_shadow, dbw_take_shadow, dbw_merge_shadow, dbw_addr_shadow, rready_shadow, bready_shadow, ev_axi_err_valid_shadow, ev_axi_err_write_shadow, ev_axi_err_id_shadow, ev_axi_err_resp_shadow, snp_room_shadow, snp_age_hold_shadow, rd_room_shadow, rd_age_hold_shadow},
          "shadow copy matches two cycles later");
    end
  end

  chx_snoop #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_snoop_shadow (
      .clk           (clk),
      .rst_n         (rst_n_shadow),
      .sweep_done    (sweep_done_shadow),
      .s_rsp_valid   (s_rsp_valid_shadow),
      .s_rsp_flit    (s_rsp_flit_shadow),
      .s_rsp_crd     (s_rsp_crd_shadow),
      .s_dat_valid   (s_dat_valid_shadow),
      .s_dat_flit    (s_dat_flit_shadow),
      .s_dat_crd     (s_dat_crd_shadow),
      .m_snp_valid   (m_snp_valid_shadow),
      .m_snp_flit    (m_snp_flit_shadow),
      .m_snp_crd     (m_snp_crd_shadow),
      .m_rsp_valid   (m_rsp_valid_shadow),
      .m_rsp_flit    (m_rsp_flit_shadow),
      .m_rsp_crd     (m_rsp_crd_shadow),
      .m_dat_valid   (m_dat_valid_shadow),
      .m_dat_flit    (m_dat_flit_shadow),
      .m_dat_slot    (m_dat_slot_shadow),
      .m_dat_addr    (m_dat_addr_shadow),
      .m_dat_crd     (m_dat_crd_shadow),
      .d_snp_valid   (d_snp_valid_shadow),
      .d_snp_flit    (d_snp_flit_shadow),
      .iss_snp_rsv   (iss_snp_rsv_shadow),
      .snp_room      (snp_room_shadow),
      .snp_age_hold  (snp_age_hold_shadow),
      .trk_snp_valid (trk_snp_valid_shadow),
      .trk_snp_flit  (trk_snp_flit_shadow),
      .trk_snp_ready (),
      .trk_rsp_valid (trk_rsp_valid_shadow),
      .trk_rsp_flit  (trk_rsp_flit_shadow),
      .trk_rsp_ready (),
      .ing_rsp_valid (ing_rsp_valid_shadow),
      .ing_rsp_flit  (ing_rsp_flit_shadow),
      .ing_rsp_ready (),
      .slot_wr_valid (slot_wr_valid_shadow),
      .slot_wr_snoop (slot_wr_snoop_shadow),
      .slot_clr_valid(slot_clr_valid_shadow),
      .slot_wr_addr  (slot_wr_addr_shadow),
      .slot_clr_trk  (slot_clr_trk_shadow),
      .slot_rd_trk   (slot_rd_trk_shadow),
      .slot_rd_mask  (slot_rd_mask_shadow),
      .map_trk       (map_trk_shadow),
      .map_line      (map_trk_line_shadow),
      .map_gen       (map_trk_gen_shadow),
      .dbw_valid     (dbw_valid_shadow),
      .dbw_line      (dbw_line_shadow),
      .dbw_beat      (dbw_beat_shadow),
      .dbw_gen       (dbw_gen_shadow),
      .dbw_take      (dbw_take_shadow),
      .dbw_merge     (dbw_merge_shadow),
      .dbw_addr      (dbw_addr_shadow),
      .merge_hold    (merge_hold_shadow),
      .info_rdq      (info_rdq_shadow),
      .info_line     (info_line_shadow),
      .info_agent    (info_agent_shadow),
      .info_txnid    (info_txnid_shadow),
      .info_state    (info_state_shadow),
      .rdf_valid     (rdf_valid_shadow),
      .rdf_rdq       (rdf_rdq_shadow),
      .rdf_beat      (rdf_beat_shadow),
      .rdf_slot      (rdf_slot_shadow),
      .rdf_err       (rdf_err_shadow),
      .rdf_pop       (rdf_pop_shadow),
      .ev_rsp_valid  (),
      .ev_rsp_hid    (),
      .ev_rsp_op     (),
      .ev_rsp_state  (),
      .ev_rsp_err    (),
      .ev_cdat_valid (ev_cdat_valid_shadow),
      .ev_cdat_rdq   (ev_cdat_rdq_shadow)
  );

  chx_axi_mgr #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_axi_mgr_shadow (
      .clk             (clk),
      .rst_n           (rst_n_shadow),
      .sweep_done      (sweep_done_shadow),
      .d_look_line     (d_look_line_shadow),
      .d_look_set      ('0),
      .wbq_hit         (),
      .wbq_idx         (),
      .wbq_ways        (),
      .rdq_hit         (),
      .rdq_idx         (),
      .rdq_ways        (),
      .reb_set         ('0),
      .rdq_reb_busy    (),
      .wbq_reb_busy    (),
      .d_ar_valid      (d_ar_valid_shadow),
      .d_ar_trk        (d_ar_trk_shadow),
      .d_ar_rec        (rec_of(d_ar_trk_shadow, d_ar_line_shadow)),
      .iss_rd_rsv      (iss_rd_rsv_shadow),
      .m_rd_unneeded   (1'b0),
      .rd_room         (rd_room_shadow),
      .rd_age_hold     (rd_age_hold_shadow),
      .trk_rd_valid    (trk_rd_valid_shadow),
      .trk_rd_trk      (trk_rd_trk_shadow),
      .trk_rd_rec      (rec_of(trk_rd_trk_shadow, trk_rd_line_shadow)),
      .trk_rd_ready    (),
      .trk_wr_valid    (trk_wr_valid_shadow),
      .trk_wr_trk      (trk_wr_trk_shadow),
      .trk_wr_line     (trk_wr_line_shadow),
      .trk_wr_way      (4'd0),
      .trk_wr_way_valid(1'b0),
      .trk_wr_ready    (),
      .slot_rd_trk     (slot_rd_trk_shadow),
      .slot_rd_mask    (slot_rd_mask_shadow),
      .wr_move_valid   (wr_move_valid_shadow),
      .wr_move_trk     (wr_move_trk_shadow),
      .wr_move_wbq     (wr_move_wbq_shadow),
      .wbq_map_idx     (map_wbq_shadow),
      .wbq_map_line    (map_wbq_line_shadow),
      .wbq_map_gen     (map_wbq_gen_shadow),
      .wbq_map_ready   (map_wbq_ready_shadow),
      .merge_hold      (merge_hold_shadow),
      .ev_wrq_valid    (),
      .ev_wrq_trk      (),
      .wbq_rel_valid   (),
      .wbq_rel_idx     (),
      .wbq_count       (),
      .wid_count       (),
      .rd_move_valid   (),
      .rd_move_trk     (),
      .rd_move_idx     (),
      .rd_move_ack     (1'b0),
      .ev_move_valid   (),
      .ev_move_trk     (),
      .ev_move_rdq     (),
      .ev_move_agent   (),
      .ev_move_txnid   (),
      .ev_move_ack     (),
      .info_rdq        (info_rdq_shadow),
      .info_line       (info_line_shadow),
      .info_agent      (info_agent_shadow),
      .info_txnid      (info_txnid_shadow),
      .info_state      (info_state_shadow),
      .ev_cdat_valid   (ev_cdat_valid_shadow),
      .ev_cdat_rdq     (ev_cdat_rdq_shadow),
      .rdq_rsp_valid   (2'b00),
      .rdq_rsp_hid     ('0),
      .rdq_rsp_op      ('0),
      .rdq_rsp_agent   ('0),
      .rdq_rsp_taken   (),
      .rdq_rsp_misfit  (),
      .rdq_end_valid   (),
      .rdq_end_idx     (),
      .rdq_rel_valid   (),
      .rdq_rel_idx     (),
      .rdq_count       (),
      .rid_count       (),
      .rdf_valid       (rdf_valid_shadow),
      .rdf_rdq         (rdf_rdq_shadow),
      .rdf_beat        (rdf_beat_shadow),
      .rdf_slot        (rdf_slot_shadow),
      .rdf_err         (rdf_err_shadow),
      .rdf_pop         (rdf_pop_shadow),
      .ar_valid        (ar_valid_shadow),
      .ar_id           (ar_id_shadow),
      .ar_line         (ar_line_shadow),
      .ar_crd          (ar_crd_shadow),
      .aw_valid        (aw_valid_shadow),
      .aw_id           (aw_id_shadow),
      .aw_line         (aw_line_shadow),
      .aw_crd          (aw_crd_shadow),
      .w_valid         (w_valid_shadow),
      .w_line          (w_line_shadow),
      .w_beat          (w_beat_shadow),
      .w_gen           (w_gen_shadow),
      .w_strb          (w_strb_shadow),
      .w_last          (w_last_shadow),
      .w_addr          (w_addr_shadow),
      .w_crd           (w_crd_shadow),
      .rready          (rready_shadow),
      .r_event         (r_event_shadow),
      .r_id            (r_id_shadow),
      .r_resp          (r_resp_shadow),
      .r_last          (r_last_shadow),
      .bready          (bready_shadow),
      .b_event         (b_event_shadow),
      .b_id            (b_id_shadow),
      .b_resp          (b_resp_shadow),
      .ev_axi_err_valid(ev_axi_err_valid_shadow),
      .ev_axi_err_write(ev_axi_err_write_shadow),
      .ev_axi_err_id   (ev_axi_err_id_shadow),
      .ev_axi_err_resp (ev_axi_err_resp_shadow)
  );

  // buffer line owners of both copies
  chx_line_map #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_line_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (trk_alloc),
      .swap_valid(wr_move_valid),
      .swap_trk  (wr_move_trk),
      .swap_wbq  (wr_move_wbq),
      .dbw_valid (dbw_valid),
      .dbw_line  (dbw_line),
      .trk_idx   (map_trk),
      .trk_line  (map_trk_line),
      .trk_gen   (map_trk_gen),
      .wbq_idx   (map_wbq),
      .wbq_line  (map_wbq_line),
      .wbq_gen   (map_wbq_gen),
      .wbq_ready (map_wbq_ready)
  );

  chx_line_map #(
      .NUM_TRK(NumTrk),
      .TRK_W  (TrkW)
  ) u_line_map_shadow (
      .clk       (clk),
      .rst_n     (rst_n_shadow),
      .alloc     (trk_alloc_shadow),
      .swap_valid(wr_move_valid_shadow),
      .swap_trk  (wr_move_trk_shadow),
      .swap_wbq  (wr_move_wbq_shadow),
      .dbw_valid (dbw_valid_shadow),
      .dbw_line  (dbw_line_shadow),
      .trk_idx   (map_trk_shadow),
      .trk_line  (map_trk_line_shadow),
      .trk_gen   (map_trk_gen_shadow),
      .wbq_idx   (map_wbq_shadow),
      .wbq_line  (map_wbq_line_shadow),
      .wbq_gen   (map_wbq_gen_shadow),
      .wbq_ready (map_wbq_ready_shadow)
  );

  // memory contents, a hash of line and beat
  function automatic beat_t memory_beat(line_t line, int beat);
    beat_t value;
    logic [63:0] x;
    for (int word = 0; word < 4; word++) begin
      x = 64'(line) * 64'h9e3779b97f4a7c15 + 64'(beat * 4 + word + 1) * 64'hbf58476d1ce4e5b9;
      x = x ^ (x >> 31);
      x = x * 64'h94d049bb133111eb;
      x = x ^ (x >> 29);
      value[word*64+:64] = x;
    end
    return value;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < 8; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ------------------------------------------------------------------
  // results

  int passed = 0;
  int failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("[%0t] FAIL: %s", $time, what);
    end
  endfunction

  // ------------------------------------------------------------------
  // knobs, set per phase

  int  cycle = 0;
  bit  run_reads = 0;
  bit  run_writes = 0;
  int  last_beat = -1;
  bit  run_snoops = 0;
  bit  run_responses = 0;
  bit  interleave_reads = 0;
  int  interleave_depth = 4;
  bit  saturate_snoops = 0;
  int  dat_credit_rate = 100;
  int  snp_credit_rate = 100;
  int  rsp_credit_rate = 100;
  int  r_gap_rate = 30;
  int  r_error_rate = 5;
  int  b_error_rate = 5;
  int  b_delay_min = 10;
  int  b_delay_max = 80;
  int  arready_rate = 70;
  int  awready_rate = 60;
  int  wready_rate = 60;
  int  snp_agent_depth = 8;

  // payloads that the shell model reads for the core's W and CompData commands
  beat_t w_model_data;
  beat_t m_dat_model_data;
  bit    m_dat_model_alone;

  // ------------------------------------------------------------------
  // shell model: core outputs reach the port three cycles after their register

  typedef struct {
    logic                   ar_valid;
    logic [`CHX_ARID_W-1:0] ar_id;
    line_t                  ar_line;
    logic                   aw_valid;
    logic [`CHX_AWID_W-1:0] aw_id;
    line_t                  aw_line;
    logic                   w_valid;
    beat_t                  w_data;
    strb_t                  w_strb;
    logic                   w_last;
    line_t                  w_addr;
    logic                   rready;
    logic                   bready;
    logic                   m_snp_valid;
    logic [`CHX_SNP_W-1:0]  m_snp_flit;
    logic                   m_rsp_valid;
    logic [`CHX_RSP_W-1:0]  m_rsp_flit;
    logic                   m_dat_valid;
    logic [`CHX_DATH_W-1:0] m_dat_flit;
    beat_t                  m_dat_data;
    bit                     m_dat_alone;
    line_t                  m_dat_addr;
    logic [1:0]             s_rsp_crd;
    logic                   s_dat_crd;
  } core_out_t;

  core_out_t delay_line[3];
  core_out_t port;

  function automatic core_out_t sample_outputs();
    core_out_t value;
    value.ar_valid    = ar_valid;
    value.ar_id       = ar_id;
    value.ar_line     = ar_line;
    value.aw_valid    = aw_valid;
    value.aw_id       = aw_id;
    value.aw_line     = aw_line;
    value.w_valid     = w_valid;
    value.w_data      = w_model_data;
    value.w_addr      = w_addr;
    value.w_strb      = w_strb;
    value.w_last      = w_last;
    value.rready      = rready;
    value.bready      = bready;
    value.m_snp_valid = m_snp_valid;
    value.m_snp_flit  = m_snp_flit;
    value.m_rsp_valid = m_rsp_valid;
    value.m_rsp_flit  = m_rsp_flit;
    value.m_dat_valid = m_dat_valid;
    value.m_dat_flit  = m_dat_flit;
    value.m_dat_data  = m_dat_model_data;
    value.m_dat_alone = m_dat_model_alone;
    value.m_dat_addr  = m_dat_addr;
    value.s_rsp_crd   = s_rsp_crd;
    value.s_dat_crd   = s_dat_crd;
    return value;
  endfunction

  // ------------------------------------------------------------------
  // reads: issue model, expected CompData and the memory read side

  typedef struct {
    line_t line;
    bit    late;
    int    beats_seen;
    int    cdat_seen;
  } read_t;

  typedef struct {
    logic [`CHX_ARID_W-1:0] id;
    line_t                  line;
    int                     ready_cycle;
    int                     next_beat;
    bit                     error[2];
  } mem_read_t;

  typedef struct {
    logic [`CHX_ARID_W-1:0] id;
    line_t                  line;
  } addr_t;

  read_t                       reads                        [int];
  int                          rdq_model                    [int];
  int                          moved_to                     [int];
  bit                          rdq_sent                     [int];
  bit                          read_error_of                [line_t];
  bit                          read_error0_of               [line_t];
  bit                          read_error1_of               [line_t];
  bit                          read_split_of                [line_t];
  int                          r_beat1_port_cycle           [line_t];
  int                          free_read_trk                [     $];
  addr_t                       ar_buffer                    [     $];
  mem_read_t                   mem_reads                    [     $];
  bit                          r_presenting = 0;
  bit                          r_port_valid = 0;
  logic      [`CHX_ARID_W-1:0] r_port_id;
  logic      [            1:0] r_port_resp;
  bit                          r_port_last;
  int                          r_index;
  int                          reads_issued = 0;
  int                          reads_done = 0;
  int                          max_rdata_level = 0;
  int                          max_wbq_level = 0;
  int                          max_wid_level = 0;
  int                          wbq_full_refusals = 0;
  int                          early_first_beats = 0;

  // read-queue lookups and release events
  line_t                       rdq_line_of                  [int];
  bit                          look_queued_reads = 0;
  int                          rdq_look_hits = 0;
  int                          rdq_look_hits_above_zero = 0;
  bit                          rdq_end_seen = 0;
  logic      [       RdqW-1:0] rdq_end_idx_seen;
  int                          expected_read_errors = 0;
  int                          read_errors_total = 0;
  int                          write_errors_total = 0;
  int                          seen_read_errors = 0;
  bit                          rid_in_use                   [    32];
  line_t                       next_line = 34'h1_0000;

  // first reads and first snoops leave stage D four cycles after issue
  typedef struct {
    bit                    ar;
    int                    ar_trk;
    line_t                 ar_line;
    bit                    snp;
    logic [`CHX_SNP_W-1:0] snp_flit;
  } pass_t;

  pass_t stage_d[int];

  // late reads from the tracker
  int    late_read_queue[$];

  // ------------------------------------------------------------------
  // writes: slot traffic, expected memory writes and B

  typedef struct {
    int           trk;
    line_t        line;
    logic [511:0] data;
    logic [63:0]  strb;
    bit           has_requester;
    bit           has_snoop;
    logic [511:0] requester_data;
    logic [63:0]  requester_mask;
    logic [511:0] snoop_data;
    int           transfers_left;
    bit           queued;
    bit           accepted;
    int           wid;
    int           entry;
    int           buffer_line;
    bit [1:0]     buffer_gen;
  } write_t;

  typedef struct {
    int         trk;
    logic [2:0] op;
    int         beat;
    beat_t      data;
    strb_t      be;
    logic [1:0] err;
    bit         last_of_transfer;
    bit         transfer_bad;
    bit         no_write;
    bit         keep;
    bit         snoop;
  } dat_beat_t;

  typedef struct {
    logic [`CHX_AWID_W-1:0] id;
    line_t                  line;
    int                     ready_cycle;
    bit                     error;
  } mem_b_t;

  write_t                      writes                     [int];
  int                          free_write_trk             [             $];
  dat_beat_t                   beat_plan                  [int]                      [$];
  int                          write_ready_queue          [             $];
  int                          write_judged               [int]                      [$];
  int                          writes_accepted_order      [             $];
  int                          writes_done = 0;
  int                          writes_started = 0;
  addr_t                       aw_buffer                  [             $];
  beat_t                       w_buffer_data              [             $];
  strb_t                       w_buffer_strb              [             $];
  bit                          w_buffer_last              [             $];
  addr_t                       mem_aw                     [             $];
  beat_t                       mem_w_data                 [             $];
  strb_t                       mem_w_strb                 [             $];
  bit                          mem_w_last                 [             $];
  mem_b_t                      mem_b                      [             $];
  bit                          b_presenting = 0;
  bit                          b_port_valid = 0;
  logic      [`CHX_AWID_W-1:0] b_port_id;
  logic      [            1:0] b_port_resp;
  int                          b_index;
  int                          dat_credits = 0;
  int                          dat_credits_total = 0;
  int                          malformed_transfers = 0;
  int                          stray_beats = 0;
  bit                          verdict_valid = 0;
  line_t                       verdict_addr = '0;
  bit                          verdict_snoop = 0;
  int                          expected_write_errors = 0;
  int                          seen_write_errors = 0;
  int                          expected_ev_b              [int]                      [$];
  int                          owt_model                  [        line_t];
  int                          entry_of_line              [        line_t];
  bit                          entry_busy                 [`CHX_WBQ_DEPTH];
  int                          entry_free_pending         [             $];
  int                          entry_free_staged          [             $];
  line_t                       owt_clear_staged           [             $];
  line_t                       look_line_driven;
  line_t                       owt_clear_pending          [             $];
  int                          serial_of_trk              [int];
  int                          write_serial = 0;

  // ------------------------------------------------------------------
  // snoops and responses

  int                          snp_credits_owed = 0;
  int                          snp_credits_out = 0;
  logic      [ `CHX_SNP_W-1:0] expected_snoops            [             $];
  int                          snoop_sequence = 0;
  int                          tracker_snoop_accept_cycle [int];
  int                          max_tracker_snoop_wait = 0;
  int                          rsp_credits_owed = 0;
  int                          rsp_credits_out = 0;
  logic      [ `CHX_RSP_W-1:0] expected_responses         [             $];
  int                          response_sequence = 0;
  int                          dat_agent_owed = 0;
  int                          dat_agent_out = 0;
  int                          s_rsp_credits              [             2] = '{0, 0};
  int                          s_rsp_credits_total        [             2] = '{0, 0};
  logic      [ `CHX_RSP_W-1:0] s_rsp_sent                 [int]                      [2];
  bit                          s_rsp_sent_valid           [int]                      [2];

  // ------------------------------------------------------------------
  // line-data buffer and read-data FIFO of the shell, with the payloads the core never sees

  localparam int DbGap = `CHX_DB_GAP;
  localparam int Words = `CHX_DB_WORDS;
  localparam int FifoSlots = 1 << `CHX_RDF_W;

  typedef struct {
    logic [`CHX_DBL_W-1:0]    line;
    bit                       beat;
    bit [1:0]                 gen;
    strb_t                    take;
    logic [`CHX_DB_WORDS-1:0] merge;
    line_t                    addr;
    beat_t                    data;
  } dbw_t;

  typedef struct {
    int   apply_cycle;
    dbw_t command;
  } pending_write_t;

  typedef struct {
    beat_t                      data;
    logic [`CHX_DB_WORDS-1:0]   written;
    logic [2*`CHX_DB_WORDS-1:0] gen;
  } stored_beat_t;

  // line owners as the core should keep them
  int                    trk_line_model        [        NumTrk];
  bit             [ 1:0] trk_gen_model         [        NumTrk];
  int                    entry_line_model      [`CHX_WBQ_DEPTH];
  bit             [ 1:0] entry_gen_model       [`CHX_WBQ_DEPTH];

  // byte masks per tracker, and the write command each kept beat must give
  logic           [63:0] requester_mask_model  [        NumTrk];
  logic           [63:0] snoop_mask_model      [        NumTrk];
  dbw_t                  expected_dbw          [int];
  pending_write_t        pending_writes        [             $];
  stored_beat_t          buffer_model          [int];
  int                    dbw_commands = 0;
  int                    merge_commands = 0;
  int                    last_write_cycle      [int];
  int                    merge_gap_min = 1000;
  int                    w_gap_min = 1000;
  int                    line_gap_min = 1000;
  int                    last_line_write_cycle [int];
  int                    w_order               [             $];
  int                    w_next_beat = 0;

  // read-data FIFO, filled in port order
  beat_t                 fifo_data             [     FifoSlots];
  bit                    fifo_full             [     FifoSlots];
  bit             [ 1:0] fifo_lap              [     FifoSlots];
  line_t                 fifo_line             [     FifoSlots];
  int                    fifo_named_cycle      [     FifoSlots];
  int                    fifo_push_slot = 0;
  bit             [ 1:0] fifo_push_lap = 0;
  int                    fifo_reuse_min = 1000;

  function automatic void reset_line_models();
    foreach (trk_line_model[trk]) begin
      trk_line_model[trk] = trk;
      trk_gen_model[trk] = 0;
      requester_mask_model[trk] = '0;
      snoop_mask_model[trk] = '0;
    end
    foreach (entry_line_model[entry]) begin
      entry_line_model[entry] = NumTrk + entry;
      entry_gen_model[entry]  = 0;
    end
    expected_dbw.delete();
    pending_writes = {};
    buffer_model.delete();
    w_order = {};
    w_next_beat = 0;
    foreach (fifo_full[slot]) begin
      fifo_full[slot] = 0;
      fifo_lap[slot] = 0;
      fifo_named_cycle[slot] = -100;
    end
    fifo_push_slot = 0;
    fifo_push_lap  = 0;
  endfunction

  // A kept beat takes all its bytes from the requester, and only the bytes the requester has not
  // written from a snoop. A word merges when it holds bytes of this use that the beat leaves.
  function automatic void expect_write_command(int trk, bit snoop, int beat, strb_t be, beat_t data,
                                               line_t addr, int port_cycle);
    strb_t requester_half = requester_mask_model[trk][beat*32+:32];
    strb_t snoop_half = snoop_mask_model[trk][beat*32+:32];
    strb_t take;
    dbw_t  command;
    if (!snoop) begin
      take = be;
      requester_mask_model[trk][beat*32+:32] = requester_half | be;
    end else if (snoop_half != 0) begin
      take = '0;
    end else begin
      take = be & ~requester_half;
      snoop_mask_model[trk][beat*32+:32] = be;
    end
    if (take == 0) return;
    command.line = `CHX_DBL_W'(trk_line_model[trk]);
    command.beat = beat[0];
    command.gen  = trk_gen_model[trk];
    command.take = take;
    for (int word = 0; word < Words; word++) begin
      command.merge[word] = take[word*8+:8] != 0 &&
          ((requester_half[word*8+:8] | snoop_half[word*8+:8]) & ~take[word*8+:8]) != 0;
    end
    command.addr = addr;
    command.data = data;
    expected_dbw[port_cycle+`CHX_DBW_LAT] = command;
  endfunction

  // Writes are applied DbGap cycles after their command, so a W read that comes sooner finds the
  // old bytes.
  function automatic void apply_writes(int now);
    while (pending_writes.size() != 0 && pending_writes[0].apply_cycle <= now) begin
      dbw_t command = pending_writes.pop_front().command;
      int key = int'(command.line) * 2 + int'(command.beat);
      stored_beat_t stored = buffer_model.exists(key) ? buffer_model[key] : '{'0, '0, '0};
      for (int word = 0; word < Words; word++) begin
        if (command.take[word*8+:8] == 0) continue;
        if (command.merge[word]) begin
          check(stored.written[word] && stored.gen[word*2+:2] == command.gen, $sformatf(
                "merge of line %0d beat %0d word %0d finds a word of this use",
                command.line,
                command.beat,
                word
                ));
          for (int byte_index = word * 8; byte_index < word * 8 + 8; byte_index++) begin
            if (command.take[byte_index]) begin
              stored.data[byte_index*8+:8] = command.data[byte_index*8+:8];
            end
          end
        end else begin
          stored.data[word*64+:64] = command.data[word*64+:64];
          stored.written[word] = 1'b1;
          stored.gen[word*2+:2] = command.gen;
        end
      end
      buffer_model[key] = stored;
    end
  endfunction

  // the shell's side of the data commands of the cycle just ended
  task automatic shell_data();
    int out_cycle = cycle - 1;

    // buffer write command
    if (expected_dbw.exists(out_cycle)) begin
      dbw_t want = expected_dbw[out_cycle];
      expected_dbw.delete(out_cycle);
      check(dbw_valid === 1'b1, $sformatf(
            "write command for the beat of cycle %0d", out_cycle - `CHX_DBW_LAT));
      if (dbw_valid === 1'b1) begin
        check(dbw_line == want.line && dbw_beat == want.beat && dbw_gen == want.gen, $sformatf(
              "write command line %0d beat %0d gen %0d, expected %0d %0d %0d",
              dbw_line,
              dbw_beat,
              dbw_gen,
              want.line,
              want.beat,
              want.gen
              ));
        check(dbw_take == want.take, $sformatf(
              "write command takes %h, expected %h", dbw_take, want.take));
        check(dbw_merge == want.merge, $sformatf(
              "write command merges %b, expected %b", dbw_merge, want.merge));
        check(dbw_addr == want.addr, "write command names the line address");
        dbw_commands++;
        if (want.merge != 0) begin
          int key = int'(want.line) * 2 + int'(want.beat);
          merge_commands++;
          if (last_write_cycle.exists(
                  key
              ) && out_cycle - last_write_cycle[key] < merge_gap_min) begin
            merge_gap_min = out_cycle - last_write_cycle[key];
          end
        end
        last_write_cycle[int'(want.line)*2+int'(want.beat)] = out_cycle;
        last_line_write_cycle[int'(want.line)] = out_cycle;
        pending_writes.push_back('{out_cycle + DbGap, want});
      end
    end else begin
      check(dbw_valid !== 1'b1, "no write command without a kept beat");
    end

    // W command, read from the buffer
    apply_writes(out_cycle);
    w_model_data = '0;
    if (w_valid === 1'b1) begin
      int key = int'(w_line) * 2 + int'(w_beat);
      stored_beat_t stored = buffer_model.exists(key) ? buffer_model[key] : '{'0, '0, '0};
      check(!(dbw_valid === 1'b1 && dbw_merge != 0), "no W command beside a merge");
      if (last_write_cycle.exists(key) && out_cycle - last_write_cycle[key] < w_gap_min) begin
        w_gap_min = out_cycle - last_write_cycle[key];
      end
      if (w_beat == 1'b0 && last_line_write_cycle.exists(
              int'(w_line)
          ) && out_cycle - last_line_write_cycle[int'(w_line)] < line_gap_min) begin
        line_gap_min = out_cycle - last_line_write_cycle[int'(w_line)];
      end
      check(w_order.size() != 0, "W command of a queued write");
      if (w_order.size() != 0) begin
        write_t write = writes[w_order[0]];
        check(
            int'(w_line) == write.buffer_line && w_gen == write.buffer_gen && w_addr == write.line,
            $sformatf(
            "W command line %0d gen %0d address %h, expected %0d %0d %h",
            w_line,
            w_gen,
            w_addr,
            write.buffer_line,
            write.buffer_gen,
            write.line
            ));
        check(int'(w_beat) == w_next_beat && w_last == (w_next_beat == 1), "W beats in order");
        w_next_beat = w_last ? 0 : 1;
        if (w_last) void'(w_order.pop_front());
      end
      for (int word = 0; word < Words; word++) begin
        if (w_strb[word*8+:8] == 0) continue;
        check(stored.written[word] && stored.gen[word*2+:2] == w_gen, $sformatf(
              "W read of line %0d beat %0d word %0d finds a word written in this use",
              w_line,
              w_beat,
              word
              ));
      end
      for (int byte_index = 0; byte_index < 32; byte_index++) begin
        if (w_strb[byte_index]) w_model_data[byte_index*8+:8] = stored.data[byte_index*8+:8];
      end
    end

    // CompData command, read from the FIFO
    m_dat_model_data  = '0;
    m_dat_model_alone = 0;
    if (m_dat_valid === 1'b1) begin
      int slot = int'(m_dat_slot[`CHX_RDF_W-1:0]);
      check(
          fifo_full[slot] && fifo_lap[slot] == m_dat_slot[`CHX_RDF_W+:2], $sformatf(
          "CompData names FIFO slot %0d lap %b, which holds a beat", slot, m_dat_slot[`CHX_RDF_W+:2]
          ));
      m_dat_model_data = fifo_data[slot];

      // The core pairs a second beat in the cycle after it hears of it, two after its port cycle.
      m_dat_model_alone = !(r_beat1_port_cycle.exists(fifo_line[slot]) &&
                            r_beat1_port_cycle[fifo_line[slot]] <= out_cycle - 3);
      fifo_full[slot] = 0;
      fifo_named_cycle[slot] = out_cycle;
    end
  endtask

  // ------------------------------------------------------------------
  // per-cycle model

  function automatic int find_index(logic [`CHX_SNP_W-1:0] queue[$], logic [`CHX_SNP_W-1:0] flit);
    foreach (queue[i]) if (queue[i] == flit) return i;
    return -1;
  endfunction

  function automatic int find_response(logic [`CHX_RSP_W-1:0] queue[$],
                                       logic [`CHX_RSP_W-1:0] flit);
    foreach (queue[i]) if (queue[i] == flit) return i;
    return -1;
  endfunction

  bit in_reset = 0;

  // AXI error events expected, each as {ID, response}
  logic [`CHX_ARID_W+1:0] expected_read_err[$];
  logic [`CHX_ARID_W+1:0] expected_write_err[$];
  logic [1:0] first_resp[int];
  logic [1:0] beat_resp;

  always @(posedge clk) begin
    cycle = cycle + 1;
    in_reset <= !rst_n;
    if (rst_n) begin
      core_out_t sample;
      shell_data();
      sample = sample_outputs();
      delay_line[2] = delay_line[1];
      delay_line[1] = delay_line[0];
      delay_line[0] = sample;
      port = delay_line[2];

      check_events();
      run_ports();
      drive_generators();
    end else begin
      if (in_reset) begin
        check(
            !m_snp_valid && !m_rsp_valid && !m_dat_valid && s_rsp_crd == 2'b00 && !s_dat_crd &&
              !ar_valid && !aw_valid && !w_valid && !rready && !bready,
            "outputs idle in reset");
      end
      reset_models();
      idle_inputs();
    end
  end

  // cycle watchdog
  // A phase that never ends must fail here rather than run into a wall-clock time-out. A passing
  // run ends after about 20,000 cycles.
  localparam int CycleLimit = 100000;

  always @(posedge clk) begin
    if (cycle >= CycleLimit) begin
      $display("[%0t] FAIL: cycle watchdog, no end after %0d cycles", $time, CycleLimit);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "unit test failed");
    end
  end

  // events from the core, sampled at the end of the cycle they were valid in
  task automatic check_events();
    // response events
    for (int lane = 0; lane < 2; lane++) begin
      bit sent;
      logic [`CHX_RSP_W-1:0] flit;
      bit in_range;
      sent = s_rsp_sent_valid.exists(cycle - 2) && s_rsp_sent_valid[cycle-2][lane];
      flit = sent ? s_rsp_sent[cycle-2][lane] : '0;
      in_range = flit[`CHX_RSP_TXNID] < NumTrk + RdqDepth;
      check(ev_rsp_valid[lane] == (sent && in_range), $sformatf("ev_rsp lane %0d valid", lane));
      if (ev_rsp_valid[lane] && sent) begin
        check(
            ev_rsp_hid[lane*8+:8] == flit[`CHX_RSP_TXNID] &&
              ev_rsp_op[lane*3+:3] == flit[`CHX_RSP_OPCODE] &&
              ev_rsp_state[lane*3+:3] == flit[`CHX_RSP_STATE] &&
              ev_rsp_err[lane*2+:2] == (flit[`CHX_RSP_ERR] == `CHX_ERR_OK ? `CHX_ERR_OK :
                                        `CHX_ERR_FAULT),
            "ev_rsp fields");
      end
    end
    if (s_rsp_sent_valid.exists(cycle - 3)) begin
      s_rsp_sent_valid.delete(cycle - 3);
      s_rsp_sent.delete(cycle - 3);
    end

    // CompData sent
    // read-queue lookup of the cycle just ended, against the entries before its moves and ends
    begin
      int hit_idx = -1;
      foreach (rdq_model[q]) begin
        if (rdq_line_of.exists(q) && rdq_line_of[q] == look_line_driven) hit_idx = q;
      end
      check(rdq_hit == (hit_idx >= 0), $sformatf("rdq_hit for line %h", look_line_driven));
      if (rdq_hit && hit_idx >= 0) begin
        check(int'(rdq_idx) == hit_idx, $sformatf("rdq_idx %0d for entry %0d", rdq_idx, hit_idx));
        rdq_look_hits++;
        if (hit_idx > 0) rdq_look_hits_above_zero++;
      end
    end

    // An entry's release event comes in the cycle after its end, and at no other time.
    check(rdq_rel_valid == rdq_end_seen && (!rdq_rel_valid || rdq_rel_idx == rdq_end_idx_seen),
          "rdq_rel follows rdq_end by one cycle");
    rdq_end_seen = rdq_end_valid;
    rdq_end_idx_seen = rdq_end_idx;

    // moves and queue entries, modelled here as lowest free first
    check(int'(rdq_count) == rdq_model.size(), "read-queue occupancy");
    if (rd_move_valid) begin
      int lowest = -1;
      for (int q = RdqDepth - 1; q >= 0; q--) if (!rdq_model.exists(q)) lowest = q;
      check(int'(rd_move_idx) == lowest, $sformatf(
            "move of %0d takes the lowest free entry %0d", rd_move_trk, lowest));
      rdq_model[int'(rd_move_idx)] = int'(rd_move_trk);
      if (reads.exists(int'(rd_move_trk)))
        rdq_line_of[int'(rd_move_idx)] = reads[int'(rd_move_trk)].line;
      moved_to[int'(rd_move_trk)] = int'(rd_move_idx);
    end
    if (rdq_end_valid) begin
      int q = int'(rdq_end_idx);
      check(rdq_model.exists(q) && rdq_sent.exists(q), $sformatf(
            "entry %0d ends after its CompData", q));
      rdq_model.delete(q);
      rdq_sent.delete(q);
      rdq_line_of.delete(q);
    end

    if (ev_cdat_valid) begin
      int trk = rdq_model.exists(int'(ev_cdat_rdq)) ? rdq_model[int'(ev_cdat_rdq)] : -1;
      rdq_sent[int'(ev_cdat_rdq)] = 1;
      check(reads.exists(trk), $sformatf("ev_cdat for live read %0d", trk));
      if (reads.exists(trk)) reads[trk].cdat_seen++;
    end

    // write queued
    if (ev_wrq_valid) begin
      int trk = int'(ev_wrq_trk);
      check(writes_accepted_order.size() != 0 && writes_accepted_order[0] == trk, $sformatf(
            "ev_wrq for tracker %0d in order", trk));
      if (writes_accepted_order.size() != 0) void'(writes_accepted_order.pop_front());
      if (serial_of_trk.exists(trk)) begin
        writes[serial_of_trk[trk]].queued = 1;
        serial_of_trk.delete(trk);
        free_write_trk.push_back(trk);
      end
    end

    // entry ends at B
    if (expected_ev_b.exists(cycle)) begin
      check(wbq_rel_valid && wbq_rel_idx == expected_ev_b[cycle][0],
            "write-back queue entry ends at its B");
      expected_ev_b.delete(cycle);
    end else begin
      check(!wbq_rel_valid, "no unexpected entry end");
    end

    // AXI error events
    if (ev_axi_err_valid) begin
      logic [`CHX_ARID_W+1:0] seen;
      seen = {ev_axi_err_id, ev_axi_err_resp};
      if (ev_axi_err_write) begin
        seen_write_errors++;
        check(expected_write_err.size() != 0 && expected_write_err[0] == seen, $sformatf(
              "write error event id %0d resp %0d", ev_axi_err_id, ev_axi_err_resp));
        if (expected_write_err.size() != 0) void'(expected_write_err.pop_front());
      end else begin
        int index = -1;
        seen_read_errors++;
        foreach (expected_read_err[i]) if (expected_read_err[i] == seen) index = i;
        check(index >= 0, $sformatf(
              "read error event id %0d resp %0d", ev_axi_err_id, ev_axi_err_resp));
        if (index >= 0) expected_read_err.delete(index);
      end
    end
    if (rst_n && !sweep_done) check(!rready && !bready, "RREADY and BREADY low in the sweep");

    // write-back queue lookup of the cycle just ended, then the B seen in that cycle
    begin
      int entries_in_use = 0;
      foreach (entry_busy[e]) entries_in_use += int'(entry_busy[e]);
      check(trk_wr_ready == (entries_in_use < `CHX_WBQ_DEPTH && !owt_model.exists(trk_wr_line)),
            "trk_wr_ready whenever an entry is free and the line is not queued");
    end
    begin
      bit expect_hit = owt_model.exists(look_line_driven);
      check(wbq_hit == expect_hit, $sformatf("wbq_hit for line %h", look_line_driven));
      if (wbq_hit && expect_hit) begin
        check(int'(wbq_idx) == entry_of_line[look_line_driven], "wbq_idx");
      end
    end
    foreach (owt_clear_pending[i]) begin
      owt_model.delete(owt_clear_pending[i]);
      entry_of_line.delete(owt_clear_pending[i]);
    end
    owt_clear_pending = {};

    // tracker handshakes of the cycle just ended, each write to the lowest free entry
    if (trk_wr_valid && trk_wr_ready) begin
      int trk = int'(trk_wr_trk);
      int serial = serial_of_trk[trk];
      int entry = -1;
      foreach (entry_busy[e]) if (!entry_busy[e] && entry < 0) entry = e;
      owt_model[writes[serial].line] = trk;
      entry_of_line[writes[serial].line] = entry;
      if (entry >= 0) entry_busy[entry] = 1;
      writes[serial].entry = entry;
      writes[serial].accepted = 1;

      // the tracker and the entry swap buffer lines
      if (entry >= 0) begin
        int line = trk_line_model[trk];
        bit [1:0] gen = trk_gen_model[trk];
        writes[serial].buffer_line = line;
        writes[serial].buffer_gen = gen;
        trk_line_model[trk] = entry_line_model[entry];
        trk_gen_model[trk] = entry_gen_model[entry];
        entry_line_model[entry] = line;
        entry_gen_model[entry] = gen;
      end
      w_order.push_back(serial);
      writes_accepted_order.push_back(trk);
      void'(write_ready_queue.pop_front());
    end
    foreach (entry_free_pending[i]) entry_busy[entry_free_pending[i]] = 0;
    entry_free_pending = {};
    if (trk_rd_valid && trk_rd_ready) void'(late_read_queue.pop_front());
    if (trk_snp_valid && trk_snp_ready) begin
      tracker_snoop_accept_cycle[int'(trk_snp_flit[`CHX_SNP_ADDR]&34'hfff_ffff)] = cycle;
    end
    if (trk_rsp_valid && trk_rsp_ready) expected_responses.push_back(trk_rsp_flit);
    if (ing_rsp_valid && ing_rsp_ready) expected_responses.push_back(ing_rsp_flit);

    if (rdf_pop && !rdf_beat && !u_axi_mgr.u_rdata.pick_paired) begin
      early_first_beats++;
    end
    if (int'(u_axi_mgr.u_wbq.count) > max_wbq_level) max_wbq_level = int'(u_axi_mgr.u_wbq.count);
    if (int'(u_axi_mgr.u_wbq.wid_count) > max_wid_level) begin
      max_wid_level = int'(u_axi_mgr.u_wbq.wid_count);
    end
    if (trk_wr_valid && !trk_wr_ready && int'(u_axi_mgr.u_wbq.count) == `CHX_WBQ_DEPTH) begin
      wbq_full_refusals++;
    end
    if (int'(u_axi_mgr.u_rdata.count_reg) > max_rdata_level) begin
      max_rdata_level = int'(u_axi_mgr.u_rdata.count_reg);
    end
  endtask

  // port side of the shell, the agents and memory, for the cycle starting now
  task automatic run_ports();
    // AR port buffer and memory read acceptance
    if (port.ar_valid) begin
      check(ar_buffer.size() < ArBufDepth, "AR port buffer has room");
      check(!rid_in_use[port.ar_id], "ARID not outstanding");
      rid_in_use[port.ar_id] = 1;
      ar_buffer.push_back('{port.ar_id, port.ar_line});
    end
    ar_crd <= 1'b0;
    if (ar_buffer.size() != 0 && chance(arready_rate)) begin
      addr_t request = ar_buffer.pop_front();
      mem_read_t read;
      read.id = request.id;
      read.line = request.line;
      read.ready_cycle = cycle + $urandom_range(120, 20);
      read.next_beat = 0;
      read.error[0] = chance(r_error_rate);
      read.error[1] = interleave_depth >= `CHX_RDATA_FIFO ? read.error[0] : chance(r_error_rate);
      read_error_of[request.line] = read.error[0] | read.error[1];
      read_error0_of[request.line] = read.error[0];
      read_error1_of[request.line] = read.error[1];
      read_split_of[request.line] = 0;
      if (read.error[0] | read.error[1]) begin
        expected_read_errors += (read.error[0] && read.error[1]) ? 2 : 1;
        read_errors_total++;
      end
      mem_reads.push_back(read);
      ar_crd <= 1'b1;
    end

    // R channel with random gaps, one burst at a time unless interleaving. The core hears of each
    // handshake one cycle after the port, through the shell's input register.
    r_event <= r_port_valid;
    r_id <= r_port_id;
    r_resp <= r_port_resp;
    r_last <= r_port_last;
    r_port_valid = 0;
    if (!r_presenting && !chance(r_gap_rate)) begin
      if (!interleave_reads) begin
        if (mem_reads.size() != 0 &&
            (mem_reads[0].next_beat == 1 || mem_reads[0].ready_cycle <= cycle)) begin
          r_presenting = 1;
          r_index = 0;
        end
      end else begin
        int candidates  [$];
        int started = 0;
        foreach (mem_reads[i]) if (mem_reads[i].next_beat == 1) started++;
        foreach (mem_reads[i]) begin
          if (mem_reads[i].next_beat == 1 ||
              (mem_reads[i].ready_cycle <= cycle && started < interleave_depth)) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0) begin
          r_presenting = 1;
          r_index = candidates[$urandom_range(candidates.size()-1)];
        end
      end
    end
    if (r_presenting && port.rready) begin
      mem_read_t read = mem_reads[r_index];
      int beat = read.next_beat;
      r_port_valid = 1;
      r_port_id = read.id;
      beat_resp = read.error[beat] ? (chance(50) ? `CHX_AXI_SLVERR : `CHX_AXI_DECERR) :
          `CHX_AXI_OKAY;
      r_port_resp = beat_resp;
      r_port_last = beat == 1;

      // the payload takes the next FIFO slot, which its last CompData must have left
      check(!fifo_full[fifo_push_slot], $sformatf(
            "R beat into FIFO slot %0d, which is free", fifo_push_slot));
      check(fifo_named_cycle[fifo_push_slot] + 2 <= cycle, $sformatf(
            "R beat into FIFO slot %0d no earlier than the compare of its last CompData",
            fifo_push_slot
            ));
      if (cycle - fifo_named_cycle[fifo_push_slot] < fifo_reuse_min) begin
        fifo_reuse_min = cycle - fifo_named_cycle[fifo_push_slot];
      end
      fifo_data[fifo_push_slot] = memory_beat(read.line, beat);
      fifo_line[fifo_push_slot] = read.line;
      if (beat == 1) r_beat1_port_cycle[read.line] = cycle;
      fifo_full[fifo_push_slot] = 1;
      fifo_lap[fifo_push_slot]  = fifo_push_lap;
      if (fifo_push_slot == FifoSlots - 1) fifo_push_lap = gray_next(fifo_push_lap);
      fifo_push_slot = (fifo_push_slot + 1) % FifoSlots;
      r_presenting   = 0;
      if (beat == 0) first_resp[read.id] = beat_resp;
      if (beat == 1 && (read.error[0] || read.error[1])) begin
        if (read.error[0]) expected_read_err.push_back({read.id, first_resp[read.id]});
        if (read.error[1]) expected_read_err.push_back({read.id, beat_resp});
      end
      if (beat == 1) begin
        rid_in_use[read.id] = 0;
        mem_reads.delete(r_index);
      end else begin
        mem_reads[r_index].next_beat = 1;
      end
    end

    // CompData at the requester
    if (port.m_dat_valid) begin
      logic [`CHX_DATH_W-1:0] flit = port.m_dat_flit;
      // The port sees CompData a few cycles late, when its entry may already be reused, so the
      // read is found by its TxnID, which is a one-to-one function of the tracker here.
      int trk = -1;
      int beat = int'(flit[`CHX_DAT_BEAT]);
      for (int t = 0; t < NumTrk; t++) if (txnid_of(t) == flit[`CHX_DAT_TXNID]) trk = t;
      check(trk >= 0 && moved_to.exists(trk) && int'(flit[`CHX_DAT_DBID]) == NumTrk + moved_to[trk],
            $sformatf("CompData of read %0d names its read-queue entry", trk));
      check(dat_agent_out > 0, "m_dat flit has a credit");
      dat_agent_out--;
      dat_agent_owed++;
      check(reads.exists(trk), $sformatf("CompData for live read %0d", trk));
      if (reads.exists(trk)) begin
        line_t line = reads[trk].line;
        // A first beat that left before its second beat arrived has only its own status, and so
        // has that second beat.
        bit split = (beat == 0) ? port.m_dat_alone : read_split_of[line];
        bit failed = !split ? read_error_of[line] : (beat == 0) ? read_error0_of[line] :
            read_error1_of[line];
        logic [1:0] err = failed ? `CHX_ERR_FAULT : `CHX_ERR_OK;
        check(flit[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA, "CompData opcode");
        check(flit[`CHX_DAT_AGENT] == agent_of(trk) && flit[`CHX_DAT_TXNID] == txnid_of(trk
              ) && flit[`CHX_DAT_STATE] == state_of(trk), "CompData header from the tracker");
        if (beat == 0) read_split_of[line] = port.m_dat_alone;
        check(flit[`CHX_DAT_ERR] == err, $sformatf("CompData status of read %0d", trk));
        check(&flit[`CHX_DAT_BE], "CompData byte enables");
        check(port.m_dat_data == memory_beat(line, beat), $sformatf(
              "CompData beat %0d of read %0d", beat, trk));
        check(port.m_dat_addr == line, $sformatf("CompData of read %0d names its line", trk));
        check(beat == reads[trk].beats_seen, "CompData beats in order");
        reads[trk].beats_seen++;
        if (reads[trk].beats_seen == 2) begin
          reads_done++;
        end
      end
    end
    m_dat_crd <= 1'b0;
    if (dat_agent_owed > 0 && chance(dat_credit_rate)) begin
      m_dat_crd <= 1'b1;
      dat_agent_owed--;
      dat_agent_out++;
    end

    // retire finished reads once the tracker has seen CompData leave
    begin
      int finished[$];
      foreach (reads[trk]) begin
        if (reads[trk].beats_seen == 2 && reads[trk].cdat_seen == 1) finished.push_back(trk);
      end
      foreach (finished[i]) begin
        read_error_of.delete(reads[finished[i]].line);
        read_error0_of.delete(reads[finished[i]].line);
        read_error1_of.delete(reads[finished[i]].line);
        read_split_of.delete(reads[finished[i]].line);
        r_beat1_port_cycle.delete(reads[finished[i]].line);
        reads.delete(finished[i]);
        free_read_trk.push_back(finished[i]);
      end
    end

    // AW and W port buffers
    if (port.aw_valid) begin
      check(aw_buffer.size() < AwBufDepth, "AW port buffer has room");
      aw_buffer.push_back('{port.aw_id, port.aw_line});
    end
    if (port.w_valid) begin
      check(w_buffer_data.size() < WBufDepth, "W port buffer has room");
      w_buffer_data.push_back(port.w_data);
      w_buffer_strb.push_back(port.w_strb);
      w_buffer_last.push_back(port.w_last);
    end
    aw_crd <= 1'b0;
    w_crd  <= 1'b0;
    if (aw_buffer.size() != 0 && chance(awready_rate)) begin
      mem_aw.push_back(aw_buffer.pop_front());
      aw_crd <= 1'b1;
    end
    if (w_buffer_data.size() != 0 && chance(wready_rate)) begin
      mem_w_data.push_back(w_buffer_data.pop_front());
      mem_w_strb.push_back(w_buffer_strb.pop_front());
      mem_w_last.push_back(w_buffer_last.pop_front());
      w_crd <= 1'b1;
    end

    // memory write: an AW and its two W beats
    if (mem_aw.size() != 0 && mem_w_data.size() >= 2) begin
      addr_t request = mem_aw.pop_front();
      logic [511:0] data = {mem_w_data[1], mem_w_data[0]};
      logic [63:0] strb = {mem_w_strb[1], mem_w_strb[0]};
      bit found = 0;
      check(!mem_w_last[0] && mem_w_last[1], "WLAST on the second beat only");
      foreach (writes[serial]) begin
        if (writes[serial].accepted && writes[serial].line == request.line &&
            writes[serial].wid < 0) begin
          found = 1;
          writes[serial].wid = int'(request.id);
          check(strb == writes[serial].strb, $sformatf(
                "write strobes of tracker %0d", writes[serial].trk));
          for (int byte_index = 0; byte_index < 64; byte_index++) begin
            if (writes[serial].strb[byte_index]) begin
              check(data[byte_index*8+:8] == writes[serial].data[byte_index*8+:8], $sformatf(
                    "write byte %0d of tracker %0d", byte_index, writes[serial].trk));
            end else begin
              check(data[byte_index*8+:8] == 8'h00, "bytes without strobe are zero");
            end
          end
        end
      end
      check(found, $sformatf("memory write to an expected line %h", request.line));
      repeat (2) begin
        void'(mem_w_data.pop_front());
        void'(mem_w_strb.pop_front());
        void'(mem_w_last.pop_front());
      end
      begin
        mem_b_t response;
        response.id = request.id;
        response.line = request.line;
        response.ready_cycle = cycle + $urandom_range(b_delay_max, b_delay_min);
        response.error = chance(b_error_rate);
        if (response.error) begin
          expected_write_errors++;
          write_errors_total++;
        end
        mem_b.push_back(response);
      end
    end

    // B channel, out of order, seen by the core one cycle after the port
    foreach (entry_free_staged[i]) entry_free_pending.push_back(entry_free_staged[i]);
    foreach (owt_clear_staged[i]) owt_clear_pending.push_back(owt_clear_staged[i]);
    entry_free_staged = {};
    owt_clear_staged  = {};
    b_event <= b_port_valid;
    b_id <= b_port_id;
    b_resp <= b_port_resp;
    b_port_valid = 0;
    if (!b_presenting) begin
      foreach (mem_b[i]) begin
        if (mem_b[i].ready_cycle <= cycle && chance(40)) begin
          b_presenting = 1;
          b_index = i;
          break;
        end
      end
    end
    if (b_presenting && port.bready) begin
      mem_b_t response = mem_b[b_index];
      b_port_valid = 1;
      b_port_id = response.id;
      b_port_resp = response.error ? `CHX_AXI_SLVERR : `CHX_AXI_OKAY;
      if (response.error) expected_write_err.push_back({1'b0, response.id, `CHX_AXI_SLVERR});
      b_presenting = 0;
      mem_b.delete(b_index);
      begin
        int finished[$];
        foreach (writes[serial]) begin
          if (writes[serial].line == response.line && writes[serial].wid == int'(response.id)) begin
            check(writes[serial].queued, "B after the write was queued");
            expected_ev_b[cycle+3].push_back(writes[serial].entry);
            entry_free_staged.push_back(writes[serial].entry);
            finished.push_back(serial);
          end
        end
        foreach (finished[i]) writes.delete(finished[i]);
        writes_done += finished.size();
      end
      owt_clear_staged.push_back(response.line);
    end

    // snoops at the agents
    if (port.m_snp_valid) begin
      int index = find_index(expected_snoops, port.m_snp_flit);
      int snoop_key = int'(port.m_snp_flit[`CHX_SNP_ADDR] & 34'hfff_ffff);
      check(snp_credits_out > 0, "m_snp flit has a credit");
      snp_credits_out--;
      snp_credits_owed++;
      check(index >= 0, "m_snp flit was sent by the core");
      if (index >= 0) expected_snoops.delete(index);
      if (tracker_snoop_accept_cycle.exists(
              snoop_key
          ) && port.m_snp_flit[`CHX_SNP_OPCODE] == `CHX_SNP_CLEAN_INV) begin
        int wait_cycles = cycle - 3 - tracker_snoop_accept_cycle[snoop_key];
        if (wait_cycles > max_tracker_snoop_wait) max_tracker_snoop_wait = wait_cycles;
        tracker_snoop_accept_cycle.delete(snoop_key);
      end
    end
    m_snp_crd <= 1'b0;
    if (snp_credits_owed > 0 && chance(snp_credit_rate)) begin
      m_snp_crd <= 1'b1;
      snp_credits_owed--;
      snp_credits_out++;
    end

    // responses at the agents
    if (port.m_rsp_valid) begin
      int index = find_response(expected_responses, port.m_rsp_flit);
      check(rsp_credits_out > 0, "m_rsp flit has a credit");
      rsp_credits_out--;
      rsp_credits_owed++;
      check(index >= 0, "m_rsp flit was sent by the core");
      if (index >= 0) expected_responses.delete(index);
    end
    m_rsp_crd <= 1'b0;
    if (rsp_credits_owed > 0 && chance(rsp_credit_rate)) begin
      m_rsp_crd <= 1'b1;
      rsp_credits_owed--;
      rsp_credits_out++;
    end

    // inbound credits at the agents
    for (int lane = 0; lane < 2; lane++) begin
      if (port.s_rsp_crd[lane]) begin
        check(sweep_done, "no s_rsp credit before the sweep ends");
        s_rsp_credits[lane]++;
        s_rsp_credits_total[lane]++;
        check(s_rsp_credits[lane] <= RspDepth, "s_rsp credits within the buffer depth");
      end
    end
    if (port.s_dat_crd) begin
      check(sweep_done, "no s_dat credit before the sweep ends");
      dat_credits++;
      dat_credits_total++;
      check(dat_credits <= DatDepth, "s_dat credits within the buffer depth");
    end
  endtask

  // new traffic for the cycle starting now
  // Stage I decides late in the cycle, once the rooms of this cycle have settled, and its
  // reservations are seen by the units at the next edge. The pass reaches D four cycles later
  // and may then send what it reserved or give it back unused.
  bit stage_i_snoop;
  bit stage_i_read;
  int reservations_returned = 0;

  always @(negedge clk) begin
    stage_i_snoop = 0;
    stage_i_read  = 0;
    if (rst_n && sweep_done && (run_reads || run_snoops) && chance(
            saturate_snoops ? 100 : 70
        )) begin
      stage_i_snoop = run_snoops && snp_room && !snp_age_hold && chance(saturate_snoops ? 100 : 70);
      stage_i_read = run_reads && rd_room && !rd_age_hold && free_read_trk.size() != 0 &&
          chance(60);
    end
    iss_snp_rsv = stage_i_snoop;
    iss_rd_rsv  = stage_i_read;
  end

  task automatic drive_generators();
    pass_t pass;

    pass.ar  = 0;
    pass.snp = 0;
    if (iss_rd_rsv && !chance(15)) begin
      int trk = free_read_trk.pop_front();
      read_t read;
      read.line = next_line;
      read.late = chance(25);
      read.beats_seen = 0;
      read.cdat_seen = 0;
      next_line = next_line + 34'd5;
      reads[trk] = read;
      reads_issued++;
      if (read.late) begin
        late_read_queue.push_back(trk);
      end else begin
        pass.ar = 1;
        pass.ar_trk = trk;
        pass.ar_line = read.line;
      end
    end
    if (iss_rd_rsv && !pass.ar) reservations_returned++;
    if (iss_snp_rsv && (saturate_snoops || chance(85))) begin
      pass.snp = 1;
      pass.snp_flit = '0;
      pass.snp_flit[`CHX_SNP_OPCODE] = `CHX_SNP_SHARED_FWD;
      pass.snp_flit[`CHX_SNP_TXNID] = 8'(snoop_sequence);
      pass.snp_flit[`CHX_SNP_ADDR] = 34'(snoop_sequence);
      pass.snp_flit[`CHX_SNP_TGTVEC] = 8'($urandom);
      snoop_sequence++;
    end
    if (iss_snp_rsv && !pass.snp) reservations_returned++;
    if (pass.ar || pass.snp) stage_d[cycle+3] = pass;

    d_ar_valid  <= 1'b0;
    d_snp_valid <= 1'b0;
    if (stage_d.exists(cycle)) begin
      pass = stage_d[cycle];
      stage_d.delete(cycle);
      d_ar_valid <= pass.ar;
      d_ar_trk <= TrkW'(pass.ar_trk);
      d_ar_line <= pass.ar_line;
      d_snp_valid <= pass.snp;
      d_snp_flit <= pass.snp_flit;
      if (pass.snp) expected_snoops.push_back(pass.snp_flit);
    end

    // late reads
    trk_rd_valid <= late_read_queue.size() != 0;
    if (late_read_queue.size() != 0) begin
      trk_rd_trk  <= TrkW'(late_read_queue[0]);
      trk_rd_line <= reads[late_read_queue[0]].line;
    end

    // tracker snoops, held until taken
    if (!trk_snp_valid || trk_snp_ready) begin
      trk_snp_valid <= 1'b0;
      if (run_snoops && chance(saturate_snoops ? 10 : 20)) begin
        logic [`CHX_SNP_W-1:0] flit = '0;
        flit[`CHX_SNP_OPCODE] = `CHX_SNP_CLEAN_INV;
        flit[`CHX_SNP_TXNID]  = 8'(snoop_sequence);
        flit[`CHX_SNP_ADDR]   = 34'(snoop_sequence) | 34'h2_0000_0000;
        snoop_sequence++;
        trk_snp_valid <= 1'b1;
        trk_snp_flit  <= flit;
        expected_snoops.push_back(flit);
      end
    end

    // tracker and ingress responses, held until taken
    if (!trk_rsp_valid || trk_rsp_ready) begin
      trk_rsp_valid <= run_responses && chance(40);
      trk_rsp_flit  <= {8'(response_sequence), 22'h15};
      response_sequence++;
    end
    if (!ing_rsp_valid || ing_rsp_ready) begin
      ing_rsp_valid <= run_responses && chance(40);
      ing_rsp_flit  <= {8'(response_sequence), 22'h2a};
      response_sequence++;
    end

    // inbound responses, one credit per flit and lane
    for (int lane = 0; lane < 2; lane++) begin
      logic [`CHX_RSP_W-1:0] flit = '0;
      bit send = run_responses && s_rsp_credits[lane] > 0 && chance(50);
      s_rsp_valid[lane] <= send;
      s_rsp_sent_valid[cycle][lane] = send;
      if (send) begin
        flit[`CHX_RSP_OPCODE] = 3'($urandom);
        flit[`CHX_RSP_AGENT] = 4'($urandom);
        flit[`CHX_RSP_TXNID] = chance(90) ? 8'($urandom_range(NumTrk - 1)) : 8'($urandom);
        flit[`CHX_RSP_STATE] = 3'($urandom);
        flit[`CHX_RSP_ERR] = 2'($urandom);
        s_rsp_credits[lane]--;
      end
      s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W] <= flit;
      s_rsp_sent[cycle][lane] = flit;
    end

    drive_writes();

    // outstanding-write lookups, half of them at lines in flight
    begin
      line_t line = 34'(($urandom_range(400) * 7) + 34'h3_0000);
      if (owt_model.size() != 0 && chance(50)) begin
        int pick = $urandom_range(owt_model.size() - 1);
        foreach (owt_model[l]) begin
          if (pick == 0) line = l;
          pick--;
        end
      end
      if (look_queued_reads && rdq_model.size() != 0 && chance(60)) begin
        int pick = $urandom_range(rdq_model.size() - 1);
        foreach (rdq_model[q]) begin
          if (pick == 0 && rdq_line_of.exists(q)) line = rdq_line_of[q];
          pick--;
        end
      end
      d_look_line <= line;
      look_line_driven = line;
    end
  endtask

  // write transactions: slot clear, data beats in a random order, then the write request
  task automatic drive_writes();
    int cleared_trk = -1;

    slot_clr_valid <= 1'b0;
    trk_alloc <= '0;
    if (run_writes && free_write_trk.size() != 0 && chance(15)) begin
      int trk = free_write_trk.pop_front();
      int kind = $urandom_range(5);
      bit full = chance(40);
      int bad_beat = chance(10) ? $urandom_range(1) : -1;
      write_t write;
      dat_beat_t requester_beats[$];
      dat_beat_t snoop_beats[$];
      if (bad_beat >= 0 && kind != 0) malformed_transfers++;
      write.trk  = trk;
      write.line = 34'(($urandom_range(400) * 7) + 34'h3_0000);
      while (owt_model.exists(
          write.line
      ) || line_in_writes(
          write.line
      )) begin
        write.line = write.line + 34'd7;
      end
      write.has_requester = kind != 0;
      write.has_snoop = kind == 0 || kind >= 3;
      write.requester_mask = '0;
      write.queued = 0;
      write.accepted = 0;
      write.wid = -1;
      write.transfers_left = int'(write.has_requester) + int'(write.has_snoop);
      for (int beat = 0; beat < 2; beat++) begin
        dat_beat_t item;
        item.trk = trk;
        item.beat = beat;
        item.last_of_transfer = 0;
        item.transfer_bad = 0;
        item.no_write = 0;
        item.keep = 1;
        item.snoop = 0;
        item.err = `CHX_ERR_OK;
        if (write.has_requester) begin
          item.op = full ? `CHX_DAT_CB_WR_DATA : `CHX_DAT_NCB_WR_DATA;
          item.data = random_beat();
          item.be = full ? '1 : strb_t'({$urandom, $urandom});
          item.transfer_bad = bad_beat >= 0;
          write.requester_data[beat*256+:256] = item.data;
          write.requester_mask[beat*32+:32] = item.be;

          // a malformed beat: a bad status, or a partial copy-back; its bytes never land
          if (beat == bad_beat) begin
            if (full && chance(50)) item.be[$urandom_range(31)] = 1'b0;
            else item.err = 2'($urandom_range(3, 1));
            write.requester_mask[beat*32+:32] = '0;
            item.keep = 0;
          end
          requester_beats.push_back(item);
        end
        if (write.has_snoop) begin
          item.transfer_bad = 0;
          item.err = `CHX_ERR_OK;
          item.op = `CHX_DAT_SNP_RESP_DATA;
          item.keep = 1;
          item.snoop = 1;
          item.data = random_beat();
          item.be = '1;
          write.snoop_data[beat*256+:256] = item.data;
          snoop_beats.push_back(item);
        end
      end

      // beat 1 ahead of beat 0 now and then, or one beat last in every transfer
      if (last_beat < 0) begin
        if (requester_beats.size() != 0 && chance(25)) requester_beats.reverse();
        if (snoop_beats.size() != 0 && chance(25)) snoop_beats.reverse();
      end else if (last_beat == 0) begin
        if (requester_beats.size() != 0) requester_beats.reverse();
        if (snoop_beats.size() != 0) snoop_beats.reverse();
      end
      if (requester_beats.size() != 0) requester_beats[1].last_of_transfer = 1;
      if (snoop_beats.size() != 0) snoop_beats[1].last_of_transfer = 1;

      // expected line: requester bytes over snoop bytes, strobes from the sources present
      for (int byte_index = 0; byte_index < 64; byte_index++) begin
        if (write.has_requester && write.requester_mask[byte_index]) begin
          write.data[byte_index*8+:8] = write.requester_data[byte_index*8+:8];
        end else if (write.has_snoop) begin
          write.data[byte_index*8+:8] = write.snoop_data[byte_index*8+:8];
        end else begin
          write.data[byte_index*8+:8] = 8'h00;
        end
      end
      write.strb = write.has_snoop ? '1 : write.requester_mask;
      writes[write_serial] = write;
      serial_of_trk[trk] = write_serial;
      write_serial++;
      writes_started++;

      // the two sources one after the other in either order, or interleaved
      beat_plan[trk] = {};
      case (last_beat >= 0 ? $urandom_range(
          1
      ) : $urandom_range(
          2
      ))
        0: beat_plan[trk] = {requester_beats, snoop_beats};
        1: beat_plan[trk] = {snoop_beats, requester_beats};
        default: begin
          while (requester_beats.size() != 0 || snoop_beats.size() != 0) begin
            if (snoop_beats.size() == 0 || (requester_beats.size() != 0 && chance(50))) begin
              beat_plan[trk].push_back(requester_beats.pop_front());
            end else begin
              beat_plan[trk].push_back(snoop_beats.pop_front());
            end
          end
        end
      endcase
      slot_clr_valid <= 1'b1;
      slot_clr_trk   <= TrkW'(trk);
      cleared_trk = trk;

      // a new use of the tracker and of its buffer line
      trk_alloc <= NumTrk'(1) << trk;
      trk_gen_model[trk] = gray_next(trk_gen_model[trk]);
      requester_mask_model[trk] = '0;
      snoop_mask_model[trk] = '0;
    end

    // The tracker's verdict on each beat follows it by one cycle. A beat that it did not match
    // must leave the slot as it was.
    slot_wr_valid <= verdict_valid;
    slot_wr_snoop <= verdict_snoop;
    slot_wr_addr  <= verdict_addr;
    verdict_valid = 0;

    // one data beat per cycle from any write with beats left, never in its clear cycle
    s_dat_valid <= 1'b0;
    if (dat_credits > 0 && beat_plan.size() != 0 && chance(70)) begin
      int candidates[$];
      foreach (beat_plan[trk]) begin
        if (beat_plan[trk].size() != 0 && trk != cleared_trk) candidates.push_back(trk);
      end
      if (candidates.size() != 0) begin
        int trk = candidates[$urandom_range(candidates.size()-1)];
        bit stray = chance(8);
        dat_beat_t item = stray ? beat_plan[trk][0] : beat_plan[trk].pop_front();
        logic [`CHX_DATH_W-1:0] flit = '0;
        flit[`CHX_DAT_OPCODE] = item.op;
        flit[`CHX_DAT_AGENT] = 4'($urandom);
        flit[`CHX_DAT_TXNID] = 8'(trk);
        flit[`CHX_DAT_BEAT] = item.beat[0];
        flit[`CHX_DAT_BE] = item.be;
        flit[`CHX_DAT_ERR] = item.err;
        if (stray) begin
          flit[`CHX_DAT_OPCODE] = chance(50) ? `CHX_DAT_SNP_RESP_DATA : `CHX_DAT_NCB_WR_DATA;
          flit[`CHX_DAT_BE] = '1;
          item.keep = 0;
          item.last_of_transfer = 0;
          stray_beats++;
        end
        s_dat_valid <= 1'b1;
        s_dat_flit  <= flit;
        dat_credits--;
        verdict_valid = item.keep;
        verdict_snoop = item.snoop;
        verdict_addr  = serial_of_trk.exists(trk) ? writes[serial_of_trk[trk]].line : '0;
        if (item.keep) begin
          expect_write_command(trk, item.snoop, item.beat, item.be, item.data, verdict_addr, cycle);
        end
        if (item.last_of_transfer && !item.no_write) begin
          int serial = serial_of_trk[trk];
          writes[serial].transfers_left--;
          if (writes[serial].transfers_left == 0) begin
            write_judged[cycle+2].push_back(trk);
          end
        end
        if (beat_plan[trk].size() == 0) beat_plan.delete(trk);
      end
    end

    // The tracker asks for the write at the earliest in the cycle after it judged the last beat.
    if (write_judged.exists(cycle)) begin
      foreach (write_judged[cycle][k]) write_ready_queue.push_back(write_judged[cycle][k]);
      write_judged.delete(cycle);
    end

    // write requests once every transfer of the slot is in
    trk_wr_valid <= 1'b0;
    if (write_ready_queue.size() != 0) begin
      int trk = write_ready_queue[0];
      trk_wr_valid <= 1'b1;
      trk_wr_trk   <= TrkW'(trk);
      trk_wr_line  <= writes[serial_of_trk[trk]].line;
    end
  endtask

  function automatic bit line_in_writes(line_t line);
    foreach (writes[serial]) if (writes[serial].line == line) return 1;
    return 0;
  endfunction

  task automatic idle_inputs();
    s_rsp_valid    <= '0;
    s_rsp_flit     <= '0;
    s_dat_valid    <= 1'b0;
    s_dat_flit     <= '0;
    m_snp_crd      <= 1'b0;
    m_rsp_crd      <= 1'b0;
    m_dat_crd      <= 1'b0;
    d_snp_valid    <= 1'b0;
    d_snp_flit     <= '0;
    trk_snp_valid  <= 1'b0;
    trk_snp_flit   <= '0;
    trk_rsp_valid  <= 1'b0;
    trk_rsp_flit   <= '0;
    ing_rsp_valid  <= 1'b0;
    ing_rsp_flit   <= '0;
    slot_wr_valid  <= 1'b0;
    slot_wr_snoop  <= 1'b0;
    slot_wr_addr   <= '0;
    trk_alloc      <= '0;
    slot_clr_valid <= 1'b0;
    slot_clr_trk   <= '0;
    d_look_line    <= '0;
    d_ar_valid     <= 1'b0;
    d_ar_trk       <= '0;
    d_ar_line      <= '0;
    trk_rd_valid   <= 1'b0;
    trk_rd_trk     <= '0;
    trk_rd_line    <= '0;
    trk_wr_valid   <= 1'b0;
    trk_wr_trk     <= '0;
    trk_wr_line    <= '0;
    ar_crd         <= 1'b0;
    aw_crd         <= 1'b0;
    w_crd          <= 1'b0;
    r_event        <= 1'b0;
    r_id           <= '0;
    r_resp         <= '0;
    r_last         <= 1'b0;
    b_event        <= 1'b0;
    b_id           <= '0;
    b_resp         <= '0;
  endtask

  // The agents, the port buffers and memory are reset with the node.
  function automatic void reset_models();
    for (int stage = 0; stage < 3; stage++) delay_line[stage] = '{default: '0};
    port = '{default: '0};
    reads.delete();
    rdq_model.delete();
    rdq_sent.delete();
    rdq_line_of.delete();
    rdq_end_seen = 0;
    moved_to.delete();
    read_error_of.delete();
    read_error0_of.delete();
    read_error1_of.delete();
    read_split_of.delete();
    r_beat1_port_cycle.delete();
    expected_read_err = {};
    expected_write_err = {};
    free_read_trk = {};
    for (int trk = 0; trk < ReadTrackers; trk++) free_read_trk.push_back(trk);
    ar_buffer = {};
    mem_reads = {};
    r_presenting = 0;
    r_port_valid = 0;
    b_port_valid = 0;
    reset_line_models();
    foreach (rid_in_use[id]) rid_in_use[id] = 0;
    stage_d.delete();
    late_read_queue = {};
    writes.delete();
    free_write_trk = {};
    for (int trk = ReadTrackers; trk < NumTrk; trk++) free_write_trk.push_back(trk);
    beat_plan.delete();
    write_ready_queue = {};
    writes_accepted_order = {};
    serial_of_trk.delete();
    aw_buffer = {};
    w_buffer_data = {};
    w_buffer_strb = {};
    w_buffer_last = {};
    mem_aw = {};
    mem_w_data = {};
    mem_w_strb = {};
    mem_w_last = {};
    mem_b = {};
    b_presenting = 0;
    verdict_valid = 0;
    write_judged.delete();
    expected_ev_b.delete();
    owt_model.delete();
    entry_of_line.delete();
    foreach (entry_busy[e]) entry_busy[e] = 0;
    entry_free_pending = {};
    owt_clear_pending = {};
    entry_free_staged = {};
    owt_clear_staged = {};
    look_line_driven = '0;
    expected_read_errors = 0;
    seen_read_errors = 0;
    expected_write_errors = 0;
    seen_write_errors = 0;
    expected_snoops = {};
    tracker_snoop_accept_cycle.delete();
    expected_responses = {};
    s_rsp_sent.delete();
    s_rsp_sent_valid.delete();
    dat_credits = 0;
    dat_credits_total = 0;
    s_rsp_credits = '{0, 0};
    s_rsp_credits_total = '{0, 0};

    // agents return their own depths after reset, the home only once its sweep is over
    dat_agent_owed = 8;
    dat_agent_out = 0;
    snp_credits_owed = snp_agent_depth;
    snp_credits_out = 0;
    rsp_credits_owed = 8;
    rsp_credits_out = 0;
  endfunction

  task automatic finish_sweep();
    repeat (40) @(posedge clk);
    check(s_rsp_credits_total[0] == 0 && dat_credits_total == 0, "no credit before the sweep ends");
    sweep_done <= 1'b1;
    repeat (40) @(posedge clk);
    check(s_rsp_credits_total[0] == RspDepth && s_rsp_credits_total[1] == RspDepth,
          "s_rsp credits returned after the sweep");
    check(dat_credits_total == DatDepth, "s_dat credits returned after the sweep");
  endtask

  // ------------------------------------------------------------------
  // phases

  function automatic bit drained();
    return reads.size() == 0 && writes.size() == 0 && expected_snoops.size() == 0 &&
        expected_responses.size() == 0 && late_read_queue.size() == 0 && beat_plan.size() == 0 &&
        stage_d.size() == 0 && !trk_snp_valid && !trk_rsp_valid && !ing_rsp_valid;
  endfunction

  task automatic stop_and_drain(string phase);
    int waited = 0;
    run_reads = 0;
    run_writes = 0;
    run_snoops = 0;
    run_responses = 0;
    dat_credit_rate = 100;
    snp_credit_rate = 100;
    rsp_credit_rate = 100;
    while (!drained() && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    check(drained(), $sformatf("%s: every transaction completed", phase));
    check(fifo_full.sum() with (int'(item)) == 0 && expected_dbw.size() == 0 && w_order.size() == 0,
          $sformatf("%s: every R beat named by CompData, every command seen", phase));
    if (!drained()) begin
      $display("  reads %0d writes %0d snoops %0d responses %0d", reads.size(), writes.size(),
               expected_snoops.size(), expected_responses.size());
    end
  endtask

  // Two transfers, a snoop's and a requester's, into the slot of a tracker that no write has
  // cleared since reset. The tracker matches none of them, so nothing lands.
  task automatic slot_after_reset();
    int trk = free_write_trk[0];
    int op[2] = '{`CHX_DAT_SNP_RESP_DATA, `CHX_DAT_CB_WR_DATA};

    beat_plan[trk] = {};
    foreach (op[transfer]) begin
      for (int beat = 0; beat < 2; beat++) begin
        dat_beat_t item;
        item.trk = trk;
        item.op = 3'(op[transfer]);
        item.beat = beat;
        item.data = random_beat();
        item.be = '1;
        item.err = `CHX_ERR_OK;
        item.last_of_transfer = beat == 1;
        item.transfer_bad = 0;
        item.no_write = 1;
        item.keep = 0;
        item.snoop = transfer == 0;
        beat_plan[trk].push_back(item);
      end
    end
    while (beat_plan.exists(trk)) @(posedge clk);
    repeat (10) @(posedge clk);
    check(
        u_snoop.u_slots.requester_mask_reg[trk*64+:64] == '0 &&
          u_snoop.u_slots.snoop_mask_reg[trk*64+:64] == '0,
        "no byte of unmatched beats lands in a slot");
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    rst_n = 1'b0;
    sweep_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    finish_sweep();

    $display("phase: data into a slot not cleared since reset");
    slot_after_reset();

    // reads while CompData credits are withheld for long stretches
    $display("phase: reads with m_dat credits withheld");
    run_reads = 1;
    for (int window = 0; window < 8; window++) begin
      dat_credit_rate = 0;
      repeat (300) @(posedge clk);
      dat_credit_rate = 10 + window * 10;
      repeat (300) @(posedge clk);
    end
    stop_and_drain("reads");
    check(max_rdata_level == `CHX_RDATA_FIFO, "read-data FIFO was driven full");
    check(seen_read_errors == expected_read_errors, $sformatf(
          "read errors reported (%0d of %0d)", seen_read_errors, expected_read_errors));

    // writes with slot merges in every order, reads alongside
    $display("phase: writes and slot merges");
    run_writes = 1;
    run_reads = 1;
    r_error_rate = 0;
    repeat (6000) @(posedge clk);
    stop_and_drain("writes");
    check(writes_started > 100 && writes_done == writes_started, $sformatf(
          "writes completed (%0d of %0d)", writes_done, writes_started));
    check(seen_write_errors == expected_write_errors, $sformatf(
          "write errors reported (%0d of %0d)", seen_write_errors, expected_write_errors));

    // Every transfer sends beat 1 last, so the line's last write command comes out in the cycle of
    // the move into the queue, and the entry's ready time decides its first W read. Then the
    // same with beat 0 last.
    $display("phase: writes with one beat last, right before the move");
    run_writes = 1;
    writes_started = 0;
    writes_done = 0;
    w_gap_min = 1000;
    line_gap_min = 1000;
    last_beat = 1;
    repeat (1500) @(posedge clk);
    last_beat = 0;
    repeat (1500) @(posedge clk);
    stop_and_drain("one beat last");
    last_beat = -1;
    check(writes_started > 30 && writes_done == writes_started, $sformatf(
          "writes with one beat last completed (%0d of %0d)", writes_done, writes_started));
    $display("one beat last: fewest cycles from a line's last write command to its first W %0d,",
             line_gap_min, " from a beat's last write command to its W %0d", w_gap_min);
    check(w_gap_min >= DbGap && line_gap_min == DbGap, $sformatf(
          "W reads %0d cycles after the beat's last write and %0d after the line's",
          w_gap_min,
          line_gap_min
          ));

    // B held back long enough that every write ID is taken and the write-back queue fills
    $display("phase: writes behind slow B responses");
    run_writes = 1;
    b_delay_min = 300;
    b_delay_max = 600;
    writes_started = 0;
    writes_done = 0;
    repeat (4000) @(posedge clk);
    stop_and_drain("slow B");
    b_delay_min = 10;
    b_delay_max = 80;
    check(writes_done == writes_started, $sformatf(
          "writes behind slow B completed (%0d of %0d)", writes_done, writes_started));
    check(max_wid_level == `CHX_AXI_WR_IDS, "every write ID was in use");
    check(max_wbq_level == `CHX_WBQ_DEPTH && wbq_full_refusals > 0, $sformatf(
          "write-back queue filled (%0d entries, %0d refusals)", max_wbq_level, wbq_full_refusals));

    // snoops and responses with withheld credits, reads with interleaved data
    $display("phase: snoops, responses and interleaved read data");
    run_snoops = 1;
    run_responses = 1;
    run_reads = 1;
    interleave_reads = 1;
    r_error_rate = 5;
    early_first_beats = 0;
    for (int window = 0; window < 6; window++) begin

      // A first beat leaves alone once the FIFO's push pointer comes round to it, which four
      // interleaved bursts can already cause. The model knows from the port cycles which first
      // beats left alone and expects their own status only.
      if (window == 3) begin
        $display("first beats that left alone with up to four bursts interleaved %0d",
                 early_first_beats);

        // drain the reads first, so that every read runs under one error rule
        run_reads = 0;
        wait (reads.size() == 0);
        interleave_depth = 32;
        run_reads = 1;
      end
      snp_credit_rate = 0;
      rsp_credit_rate = 0;
      dat_credit_rate = 20;
      repeat (200) @(posedge clk);
      snp_credit_rate = 30;
      rsp_credit_rate = 50;
      dat_credit_rate = 100;
      repeat (300) @(posedge clk);
    end
    stop_and_drain("snoops");

    // tracker snoops under a full load of first snoops
    $display("phase: tracker snoops behind first snoops");
    snp_agent_depth = 16;
    snp_credits_owed += 8;
    saturate_snoops = 1;
    run_snoops = 1;
    max_tracker_snoop_wait = 0;
    repeat (3000) @(posedge clk);
    stop_and_drain("saturated snoops");
    check(max_tracker_snoop_wait > 0 && max_tracker_snoop_wait <= `CHX_SNP_AGE_LIMIT + 8, $sformatf(
          "tracker snoop waited at most %0d cycles", max_tracker_snoop_wait));

    check(seen_read_errors == expected_read_errors, $sformatf(
          "read errors reported in total (%0d of %0d)", seen_read_errors, expected_read_errors));
    // reset in the middle of every kind of traffic, then the same traffic again
    $display("phase: reset under traffic");
    saturate_snoops = 0;
    run_reads = 1;
    run_writes = 1;
    run_snoops = 1;
    run_responses = 1;
    dat_credit_rate = 30;
    repeat (700) @(posedge clk);
    check(reads.size() != 0 && writes.size() != 0, "traffic in flight at reset");
    rst_n <= 1'b0;
    sweep_done <= 1'b0;
    run_reads = 0;
    run_writes = 0;
    run_snoops = 0;
    run_responses = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    finish_sweep();
    run_reads = 1;
    run_writes = 1;
    run_snoops = 1;
    run_responses = 1;
    repeat (1500) @(posedge clk);
    stop_and_drain("after reset");

    // lookups that hit queued reads, with many reads in the queue
    $display("phase: lookups of queued reads");
    look_queued_reads = 1;
    run_reads = 1;
    dat_credit_rate = 20;
    repeat (2000) @(posedge clk);
    stop_and_drain("queued-read lookups");
    look_queued_reads = 0;
    $display("queued-read lookups that hit %0d, %0d of them above entry 0", rdq_look_hits,
             rdq_look_hits_above_zero);
    check(rdq_look_hits_above_zero > 50, "lookups hit queued reads above entry 0");

    $display("reads %0d with %0d errors, writes %0d with %0d malformed transfers and %0d errors",
             reads_issued, read_errors_total, writes_started, malformed_transfers,
             write_errors_total);
    $display("unmatched beats into live slots %0d", stray_beats);
    $display("buffer write commands %0d, %0d merging, a merge %0d cycles after its beat's write",
             dbw_commands, merge_commands, merge_gap_min);
    $display("fewest cycles from a CompData command to the next R beat in its FIFO slot %0d",
             fifo_reuse_min);
    check(merge_commands > 50, "merging write commands sent");
    check(fifo_reuse_min <= 4, "a FIFO slot was refilled soon after the compare of its CompData");
    check(stray_beats > 50, "unmatched beats sent into live slots");
    $display("snoops %0d, longest tracker snoop wait %0d", snoop_sequence, max_tracker_snoop_wait);
    $display("peak read-data level %0d, first beats released before their partner %0d",
             max_rdata_level, early_first_beats);
    check(reservations_returned > 100, $sformatf(
          "%0d reservations returned unused", reservations_returned));
    $display("%0d cycles", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end

endmodule

// One copy of the slice's ordering logic.
//
// The lockstep shell instantiates this core twice. Every input arrives through the shell's input
// tap and every output is compared before it reaches a port, the tag RAM or the registers. The
// core holds no RAM and no line data of its own. The shell owns the tag array and the line-data
// buffer, and the core tells the buffer where each s_dat beat goes and which beat leaves on W or
// m_dat.

`include "chx_defines.vh"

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
    parameter RDQ_W      = `CHX_RDQ_W,
    parameter DATA_ROWS  = 1 << `CHX_DBL_W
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

    // line-data buffer write commands
    output wire                     dbw_valid,
    output wire [   `CHX_DBL_W-1:0] dbw_line,
    output wire                     dbw_beat,
    output wire [              1:0] dbw_gen,
    output wire [    `CHX_BE_W-1:0] dbw_take,
    output wire [`CHX_DB_WORDS-1:0] dbw_merge,
    output wire [  `CHX_LINE_W-1:0] dbw_addr,

    // AXI responses as handshake events, one cycle after the port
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
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval,
    /* verilator lint_on UNUSEDSIGNAL */

    // events for the ledger, logs and counters
    output wire                             acc_valid,
    output wire [                TRK_W-1:0] acc_trk,
    output wire [         `CHX_AGENT_W-1:0] acc_agent,
    output wire [         `CHX_TXNID_W-1:0] acc_txnid,
    output wire                             rel_valid,
    output wire [                TRK_W-1:0] rel_trk,
    output wire                             ev_move_valid,
    output wire [                TRK_W-1:0] ev_move_trk,
    output wire [                RDQ_W-1:0] ev_move_rdq,
    output wire [         `CHX_AGENT_W-1:0] ev_move_agent,
    output wire [         `CHX_TXNID_W-1:0] ev_move_txnid,
    output wire                             ev_move_ack,
    output wire                             rdq_rel_valid,
    output wire [                RDQ_W-1:0] rdq_rel_idx,
    output wire                             ev_ecc_ce_valid,
    output wire                             ev_ecc_ue_valid,
    output wire [                SET_W-1:0] ev_ecc_set,
    output wire [                WAY_W-1:0] ev_ecc_way,
    output wire [           `CHX_ECC_W-1:0] ev_ecc_syndrome,
    output wire                             ev_ecc_index_err,
    output wire [                WAY_W-1:0] ev_ecc_ce_way,
    output wire [           `CHX_ECC_W-1:0] ev_ecc_ce_syndrome,
    output wire [                  WAY_W:0] ev_ecc_ce_count,
    output wire [                  WAY_W:0] ev_ecc_ue_count,
    output wire                             ev_axi_err_valid,
    output wire                             ev_axi_err_write,
    output wire [          `CHX_ARID_W-1:0] ev_axi_err_id,
    output wire [                      1:0] ev_axi_err_resp,
    output wire                             ev_proto_err_valid,
    output wire                             ev_quar_overflow,
    output wire [      `CHX_QUAR_DEPTH-1:0] quar_valid,
    output wire [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    output wire [      `CHX_QUAR_DEPTH-1:0] quar_rebuild,
    output wire                             ev_proto_err_more,
    output wire [         `CHX_AGENT_W-1:0] ev_proto_err_agent,
    output wire [         `CHX_PCHAN_W-1:0] ev_proto_err_chan,
    output wire [        `CHX_DAT_OP_W-1:0] ev_proto_err_opcode,
    output wire [          `CHX_PERR_W-1:0] ev_proto_err_reason,
    output wire                             core_ready
);

  // issue stage to pipeline
  wire                       iss_valid;
  wire [    `CHX_PASS_W-1:0] iss_kind;
  wire [          TRK_W-1:0] iss_trk;
  wire [   `CHX_CLASS_W-1:0] iss_class;
  wire [     `CHX_REQ_W-1:0] iss_req;

  // tracker pool status and replay queue
  wire [            TRK_W:0] trk_free_count;
  wire [          TRK_W-1:0] trk_alloc_idx;
  wire                       rpl_valid;
  wire [          TRK_W-1:0] rpl_trk;
  wire [     `CHX_REQ_W-1:0] rpl_req;
  wire                       rpl_take;

  // retry and grant responses from ingress
  wire                       ing_rsp_valid;
  wire [     `CHX_RSP_W-1:0] ing_rsp_flit;
  wire                       ing_rsp_ready;

  // first snoop and first read reservations
  wire                       iss_snp_rsv;
  wire                       iss_rd_rsv;
  wire                       snp_room;
  wire                       snp_room_early;
  wire                       snp_room_two;
  wire                       snp_age_hold;
  wire                       rd_room;
  wire                       rd_room_early;
  wire                       rd_room_two;
  wire                       rd_age_hold;

  // scrub walk
  wire                       scrub_req;
  wire [          SET_W-1:0] scrub_set;
  wire                       scrub_take;

  // set rebuild
  wire                       d_park;
  wire                       reb_idle;
  wire                       reb_ready;
  wire                       reb_end;
  wire                       reb_start;
  wire [    `CHX_LINE_W-1:0] reb_start_line;
  wire [          SET_W-1:0] reb_set;
  wire                       reb_clear;

  // stage D lookups
  wire                       d_look_valid;
  wire [          TRK_W-1:0] d_look_trk;
  wire [    `CHX_LINE_W-1:0] d_look_line;
  wire [          SET_W-1:0] d_look_set;
  wire                       cam_chain;
  wire [          TRK_W-1:0] cam_tail;
  wire [       NUM_WAYS-1:0] busy_ways;
  wire                       rdq_hit;
  wire [          RDQ_W-1:0] rdq_idx;
  wire [       NUM_WAYS-1:0] rdq_ways;
  wire [          SET_W-1:0] rebuild_set;
  wire                       rdq_reb_busy;
  wire                       ev_avail;
  wire                       ev_room;
  wire                       ev_allowed = ev_avail & ev_room;
  wire [          TRK_W-1:0] ev_idx;
  wire                       wbq_hit;
  wire [     `CHX_WBQ_W-1:0] wbq_idx;
  wire [       NUM_WAYS-1:0] wbq_ways;
  wire                       wbq_reb_busy;
  wire                       excl_hold;

  // stage D decision
  wire                       d_valid;
  wire [          TRK_W-1:0] d_trk;
  wire [     `CHX_ACT_W-1:0] d_action;
  wire [          TRK_W-1:0] d_tail;
  wire [     `CHX_WBQ_W-1:0] d_wbq;
  wire [          RDQ_W-1:0] d_rdq;
  wire [          SET_W-1:0] d_set;
  wire [          WAY_W-1:0] d_way;
  wire                       d_way_valid;
  wire [    `CHX_PLAN_W-1:0] d_plan;
  wire                       d_ev_valid;
  wire [          TRK_W-1:0] d_ev_trk;
  wire [    `CHX_LINE_W-1:0] d_ev_line;
  wire [    `CHX_PRES_W-1:0] d_ev_tgt;

  // first snoop and first read of a pass
  wire                       d_snp_valid;
  wire [     `CHX_SNP_W-1:0] d_snp_flit;
  wire                       d_ar_valid;
  wire                       m_rd_unneeded;
  wire [          TRK_W-1:0] d_ar_trk;
  wire [      `CHX_MV_W-1:0] d_ar_rec;

  // tracker actions
  wire                       trk_snp_valid;
  wire [     `CHX_SNP_W-1:0] trk_snp_flit;
  wire                       trk_snp_ready;
  wire                       trk_rsp_valid;
  wire [     `CHX_RSP_W-1:0] trk_rsp_flit;
  wire                       trk_rsp_ready;
  wire                       trk_rd_valid;
  wire [          TRK_W-1:0] trk_rd_trk;
  wire [      `CHX_MV_W-1:0] trk_rd_rec;
  wire                       trk_rd_ready;
  wire                       trk_wr_valid;
  wire [          TRK_W-1:0] trk_wr_trk;
  wire [    `CHX_LINE_W-1:0] trk_wr_line;
  wire [          WAY_W-1:0] trk_wr_way;
  wire                       trk_wr_way_valid;
  wire                       trk_wr_ready;
  wire                       slot_clr_valid;
  wire [          TRK_W-1:0] slot_clr_trk;

  // read-queue fields for CompData
  wire [          RDQ_W-1:0] info_rdq;
  wire [    `CHX_LINE_W-1:0] info_line;
  wire [   `CHX_AGENT_W-1:0] info_agent;
  wire [   `CHX_TXNID_W-1:0] info_txnid;
  wire [      `CHX_ST_W-1:0] info_state;

  // events into the tracker
  wire [                1:0] ev_rsp_valid;
  wire [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid;
  wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op;
  wire [    2*`CHX_ST_W-1:0] ev_rsp_state;
  wire [   2*`CHX_ERR_W-1:0] ev_rsp_err;
  wire                       slot_wr_valid;
  wire                       slot_wr_snoop;
  wire [    `CHX_LINE_W-1:0] slot_wr_addr;
  wire [        NUM_TRK-1:0] trk_alloc;
  wire                       ev_cdat_valid;
  wire [          RDQ_W-1:0] ev_cdat_rdq;
  wire                       ev_wrq_valid;
  wire [          TRK_W-1:0] ev_wrq_trk;
  wire                       wbq_rel_valid;
  wire [     `CHX_WBQ_W-1:0] wbq_rel_idx;

  // the move to the read queue and queued reads
  wire                       rd_move_valid;
  wire [          TRK_W-1:0] rd_move_trk;
  wire [          RDQ_W-1:0] rd_move_idx;
  wire                       rd_move_ack;
  wire                       rdq_end_valid;
  wire [          RDQ_W-1:0] rdq_end_idx;
  wire [ 2*`CHX_AGENT_W-1:0] rsp_agent;
  wire [                1:0] rdq_rsp_taken;
  wire [                1:0] rdq_rsp_misfit;

  // Pool occupancy, read by the testbench and compared nowhere.
  // verilator lint_off UNUSEDSIGNAL
  wire [            RDQ_W:0] rdq_count;
  wire [      `CHX_ARID_W:0] rid_count;
  wire [       `CHX_WBQ_W:0] wbq_count;
  wire [      `CHX_AWID_W:0] wid_count;
  // verilator lint_on UNUSEDSIGNAL

  // strobes of a write moving into the write-back queue
  wire [          TRK_W-1:0] slot_rd_trk;
  wire [    2*`CHX_BE_W-1:0] slot_rd_mask;
  wire                       merge_hold;

  // buffer lines
  wire                       wr_move_valid;
  wire [          TRK_W-1:0] wr_move_trk;
  wire [     `CHX_WBQ_W-1:0] wr_move_wbq;
  wire [          TRK_W-1:0] map_trk;
  wire [     `CHX_DBL_W-1:0] map_trk_line;
  wire [                1:0] map_trk_gen;
  wire [     `CHX_WBQ_W-1:0] map_wbq;
  wire [     `CHX_DBL_W-1:0] map_wbq_line;
  wire [                1:0] map_wbq_gen;
  wire                       map_wbq_ready;

  // read-data FIFO headers towards m_dat
  wire                       rdf_valid;
  wire [          RDQ_W-1:0] rdf_rdq;
  wire                       rdf_beat;
  wire [     `CHX_RDF_W+1:0] rdf_slot;
  wire                       rdf_err;
  wire                       rdf_pop;

  // reset sweep
  wire                       sweep_done;

  assign core_ready = sweep_done;

  // request ingress
  chx_ingress #(
      .SLICE_ID (SLICE_ID),
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .NUM_SETS (NUM_SETS),
      .SET_W    (SET_W),
      .REQ_DEPTH(REQ_DEPTH),
      .DATA_ROWS(DATA_ROWS)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_req_valid   (s_req_valid),
      .s_req_flit    (s_req_flit),
      .s_req_crd     (s_req_crd),
      .iss_valid     (iss_valid),
      .iss_kind      (iss_kind),
      .iss_trk       (iss_trk),
      .iss_class     (iss_class),
      .iss_req       (iss_req),
      .ram_rd_en     (ram_rd_en),
      .ram_rd_bank   (ram_rd_bank),
      .ram_rd_index  (ram_rd_index),
      .trk_free_count(trk_free_count),
      .trk_alloc_idx (trk_alloc_idx),
      .rpl_valid     (rpl_valid),
      .rpl_trk       (rpl_trk),
      .rpl_req       (rpl_req),
      .rpl_take      (rpl_take),
      .ev_room       (ev_room),
      .reb_idle      (reb_idle),
      .ing_rsp_valid (ing_rsp_valid),
      .ing_rsp_flit  (ing_rsp_flit),
      .ing_rsp_ready (ing_rsp_ready),
      .snp_room      (snp_room),
      .snp_room_early(snp_room_early),
      .snp_room_two  (snp_room_two),
      .snp_age_hold  (snp_age_hold),
      .rd_room       (rd_room),
      .rd_room_early (rd_room_early),
      .rd_room_two   (rd_room_two),
      .rd_age_hold   (rd_age_hold),
      .iss_snp_rsv   (iss_snp_rsv),
      .iss_rd_rsv    (iss_rd_rsv),
      .scrub_req     (scrub_req),
      .scrub_set     (scrub_set),
      .scrub_take    (scrub_take),
      .acc_valid     (acc_valid),
      .acc_trk       (acc_trk),
      .acc_agent     (acc_agent),
      .acc_txnid     (acc_txnid),
      .sweep_done    (sweep_done)
  );

  // snoop-filter pipeline with the tag-array codec
  chx_sf_pipe #(
      .SLICE_ID(SLICE_ID),
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS(NUM_SETS),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_sf_pipe (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid         (iss_valid),
      .iss_kind          (iss_kind),
      .iss_trk           (iss_trk),
      .iss_req           (iss_req),
      .ram_rd_data       (ram_rd_data),
      .ram_wr_en         (ram_wr_en),
      .ram_wr_bank       (ram_wr_bank),
      .ram_wr_index      (ram_wr_index),
      .ram_wr_data       (ram_wr_data),
      .d_look_valid      (d_look_valid),
      .d_look_trk        (d_look_trk),
      .d_look_line       (d_look_line),
      .d_look_set        (d_look_set),
      .cam_chain         (cam_chain),
      .cam_tail          (cam_tail),
      .busy_ways         (busy_ways),
      .ev_avail          (ev_allowed),
      .ev_idx            (ev_idx),
      .wbq_hit           (wbq_hit),
      .wbq_idx           (wbq_idx),
      .rdq_hit           (rdq_hit),
      .rdq_idx           (rdq_idx),
      .excl_hold         (excl_hold),
      .d_valid           (d_valid),
      .d_trk             (d_trk),
      .d_action          (d_action),
      .d_tail            (d_tail),
      .d_wbq             (d_wbq),
      .d_rdq             (d_rdq),
      .d_set             (d_set),
      .d_way             (d_way),
      .d_way_valid       (d_way_valid),
      .d_plan            (d_plan),
      .d_ev_valid        (d_ev_valid),
      .d_ev_trk          (d_ev_trk),
      .d_ev_line         (d_ev_line),
      .d_ev_tgt          (d_ev_tgt),
      .d_snp_valid       (d_snp_valid),
      .d_snp_flit        (d_snp_flit),
      .d_ar_valid        (d_ar_valid),
      .d_ar_trk          (d_ar_trk),
      .d_ar_rec          (d_ar_rec),
      .d_park            (d_park),
      .m_rd_unneeded     (m_rd_unneeded),
      .reb_idle          (reb_idle),
      .reb_ready         (reb_ready),
      .reb_end           (reb_end),
      .reb_start         (reb_start),
      .reb_start_line    (reb_start_line),
      .reb_set           (reb_set),
      .reb_clear         (reb_clear),
      .ev_ecc_ce_valid   (ev_ecc_ce_valid),
      .ev_ecc_ue_valid   (ev_ecc_ue_valid),
      .ev_ecc_set        (ev_ecc_set),
      .ev_ecc_way        (ev_ecc_way),
      .ev_ecc_syndrome   (ev_ecc_syndrome),
      .ev_ecc_index_err  (ev_ecc_index_err),
      .ev_ecc_ce_way     (ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(ev_ecc_ce_syndrome),
      .ev_ecc_ce_count   (ev_ecc_ce_count),
      .ev_ecc_ue_count   (ev_ecc_ue_count),
      .quar_valid        (quar_valid),
      .quar_set          (quar_set),
      .quar_rebuild      (quar_rebuild),
      .ev_quar_overflow  (ev_quar_overflow)
  );

  // scrubber
  chx_scrub #(
      .NUM_SETS(NUM_SETS),
      .SET_W   (SET_W)
  ) u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_scrub_en      (cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .reb_ready         (reb_ready),
      .reb_set           (reb_set),
      .scrub_req         (scrub_req),
      .scrub_set         (scrub_set),
      .scrub_take        (scrub_take)
  );

  // transaction tracker
  chx_tracker #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS(NUM_SETS),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W   (RDQ_W)
  ) u_tracker (
      .clk                (clk),
      .rst_n              (rst_n),
      .iss_valid          (iss_valid),
      .iss_kind           (iss_kind),
      .iss_trk            (iss_trk),
      .iss_class          (iss_class),
      .iss_req            (iss_req),
      .trk_free_count     (trk_free_count),
      .trk_alloc_idx      (trk_alloc_idx),
      .rpl_valid          (rpl_valid),
      .rpl_trk            (rpl_trk),
      .rpl_req            (rpl_req),
      .rpl_take           (rpl_take),
      .d_look_valid       (d_look_valid),
      .d_look_trk         (d_look_trk),
      .d_look_line        (d_look_line),
      .d_look_set         (d_look_set),
      .rdq_ways           (rdq_ways),
      .wbq_ways           (wbq_ways),
      .cam_chain          (cam_chain),
      .cam_tail           (cam_tail),
      .busy_ways          (busy_ways),
      .ev_avail           (ev_avail),
      .ev_idx             (ev_idx),
      .excl_hold          (excl_hold),
      .d_valid            (d_valid),
      .d_trk              (d_trk),
      .d_action           (d_action),
      .d_tail             (d_tail),
      .d_wbq              (d_wbq),
      .d_rdq              (d_rdq),
      .d_set              (d_set),
      .d_way              (d_way),
      .d_way_valid        (d_way_valid),
      .d_plan             (d_plan),
      .d_snp_op           (d_snp_flit[`CHX_SNP_OPCODE]),
      .d_ev_valid         (d_ev_valid),
      .d_ev_trk           (d_ev_trk),
      .d_ev_line          (d_ev_line),
      .d_ev_tgt           (d_ev_tgt),
      .d_park             (d_park),
      .reb_start          (reb_start),
      .reb_start_line     (reb_start_line),
      .reb_clear          (reb_clear),
      .reb_idle           (reb_idle),
      .reb_ready          (reb_ready),
      .reb_end            (reb_end),
      .rebuild_set        (rebuild_set),
      .rdq_reb_busy       (rdq_reb_busy),
      .wbq_reb_busy       (wbq_reb_busy),
      .trk_snp_valid      (trk_snp_valid),
      .trk_snp_flit       (trk_snp_flit),
      .trk_snp_ready      (trk_snp_ready),
      .trk_rsp_valid      (trk_rsp_valid),
      .trk_rsp_flit       (trk_rsp_flit),
      .trk_rsp_ready      (trk_rsp_ready),
      .trk_rd_valid       (trk_rd_valid),
      .trk_rd_trk         (trk_rd_trk),
      .trk_rd_rec         (trk_rd_rec),
      .trk_rd_ready       (trk_rd_ready),
      .trk_wr_valid       (trk_wr_valid),
      .trk_wr_trk         (trk_wr_trk),
      .trk_wr_line        (trk_wr_line),
      .trk_wr_way         (trk_wr_way),
      .trk_wr_way_valid   (trk_wr_way_valid),
      .trk_wr_ready       (trk_wr_ready),
      .slot_wr_valid      (slot_wr_valid),
      .slot_wr_snoop      (slot_wr_snoop),
      .slot_wr_addr       (slot_wr_addr),
      .trk_alloc          (trk_alloc),
      .slot_clr_valid     (slot_clr_valid),
      .slot_clr_trk       (slot_clr_trk),
      .rd_move_valid      (rd_move_valid),
      .rd_move_trk        (rd_move_trk),
      .rd_move_idx        (rd_move_idx),
      .rd_move_ack        (rd_move_ack),
      .rdq_end_valid      (rdq_end_valid),
      .rdq_end_idx        (rdq_end_idx),
      .ev_rsp_valid       (ev_rsp_valid),
      .ev_rsp_hid         (ev_rsp_hid),
      .ev_rsp_op          (ev_rsp_op),
      .ev_rsp_state       (ev_rsp_state),
      .ev_rsp_err         (ev_rsp_err),
      .ev_wrq_valid       (ev_wrq_valid),
      .ev_wrq_trk         (ev_wrq_trk),
      .wbq_rel_valid      (wbq_rel_valid),
      .wbq_rel_idx        (wbq_rel_idx),
      .rsp_agent          (rsp_agent),
      .rdq_rsp_taken      (rdq_rsp_taken),
      .rdq_rsp_misfit     (rdq_rsp_misfit),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_flit         (s_rsp_flit),
      .s_dat_valid        (s_dat_valid),
      .s_dat_flit         (s_dat_flit),
      .rel_valid          (rel_valid),
      .rel_trk            (rel_trk),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason)
  );

  // snoop dispatcher, response collector and byte masks
  chx_snoop #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W)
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
      .iss_snp_rsv   (iss_snp_rsv),
      .d_snp_valid   (d_snp_valid),
      .d_snp_flit    (d_snp_flit),
      .snp_room      (snp_room),
      .snp_room_early(snp_room_early),
      .snp_room_two  (snp_room_two),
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
      .slot_wr_addr  (slot_wr_addr),
      .slot_clr_valid(slot_clr_valid),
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

  // AXI4 memory manager
  chx_axi_mgr #(
      .SLICE_ID  (SLICE_ID),
      .NUM_TRK   (NUM_TRK),
      .TRK_W     (TRK_W),
      .SET_W     (SET_W),
      .NUM_WAYS  (NUM_WAYS),
      .WAY_W     (WAY_W),
      .RDQ_DEPTH (RDQ_DEPTH),
      .RDQ_W     (RDQ_W),
      .AXI_RD_IDS(AXI_RD_IDS),
      .AXI_WR_IDS(AXI_WR_IDS)
  ) u_axi_mgr (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .d_look_line     (d_look_line),
      .d_look_set      (d_look_set),
      .wbq_hit         (wbq_hit),
      .wbq_idx         (wbq_idx),
      .wbq_ways        (wbq_ways),
      .rdq_hit         (rdq_hit),
      .rdq_idx         (rdq_idx),
      .rdq_ways        (rdq_ways),
      .reb_set         (rebuild_set),
      .wbq_reb_busy    (wbq_reb_busy),
      .rdq_reb_busy    (rdq_reb_busy),
      .iss_rd_rsv      (iss_rd_rsv),
      .m_rd_unneeded   (m_rd_unneeded),
      .d_ar_valid      (d_ar_valid),
      .d_ar_trk        (d_ar_trk),
      .d_ar_rec        (d_ar_rec),
      .rd_room         (rd_room),
      .rd_room_early   (rd_room_early),
      .rd_room_two     (rd_room_two),
      .rd_age_hold     (rd_age_hold),
      .trk_rd_valid    (trk_rd_valid),
      .trk_rd_trk      (trk_rd_trk),
      .trk_rd_rec      (trk_rd_rec),
      .trk_rd_ready    (trk_rd_ready),
      .trk_wr_valid    (trk_wr_valid),
      .trk_wr_trk      (trk_wr_trk),
      .trk_wr_line     (trk_wr_line),
      .trk_wr_way      (trk_wr_way),
      .trk_wr_way_valid(trk_wr_way_valid),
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
      .wbq_count       (wbq_count),
      .wid_count       (wid_count),
      .rd_move_valid   (rd_move_valid),
      .rd_move_trk     (rd_move_trk),
      .rd_move_idx     (rd_move_idx),
      .rd_move_ack     (rd_move_ack),
      .ev_move_valid   (ev_move_valid),
      .ev_move_trk     (ev_move_trk),
      .ev_move_rdq     (ev_move_rdq),
      .ev_move_agent   (ev_move_agent),
      .ev_move_txnid   (ev_move_txnid),
      .ev_move_ack     (ev_move_ack),
      .info_rdq        (info_rdq),
      .info_line       (info_line),
      .info_agent      (info_agent),
      .info_txnid      (info_txnid),
      .info_state      (info_state),
      .ev_cdat_valid   (ev_cdat_valid),
      .ev_cdat_rdq     (ev_cdat_rdq),
      .rdq_rsp_valid   (ev_rsp_valid),
      .rdq_rsp_hid     (ev_rsp_hid),
      .rdq_rsp_op      (ev_rsp_op),
      .rdq_rsp_agent   (rsp_agent),
      .rdq_rsp_taken   (rdq_rsp_taken),
      .rdq_rsp_misfit  (rdq_rsp_misfit),
      .rdq_end_valid   (rdq_end_valid),
      .rdq_end_idx     (rdq_end_idx),
      .rdq_rel_valid   (rdq_rel_valid),
      .rdq_rel_idx     (rdq_rel_idx),
      .rdq_count       (rdq_count),
      .rid_count       (rid_count),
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

  // buffer line owners
  chx_line_map #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .WBQ_DEPTH(`CHX_WBQ_DEPTH),
      .WBQ_W    (`CHX_WBQ_W)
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

endmodule

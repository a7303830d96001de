// Stage D of the snoop-filter pipeline: the directory decision of one pass.
//
// From the matched row and the lookup answers of the tracker and the AXI manager we pick the
// tracker action, the new row, the victim and its eviction, the plan and the pass's first snoop
// or read. Everything here is combinational and the owning units register it at the end of the
// cycle. A miss in a quarantined set, or in a row with an uncorrectable way, is not trusted: the
// bad ways are written invalid and the request snoops every cluster instead of reading memory.
// While a set is rebuilt, its general requests are parked behind the rebuild tracker, and the
// scrub pass that ends the rebuild writes the row all-invalid.

`include "chx_defines.vh"

module chx_sf_decide #(
    parameter SLICE_ID = 0,
    parameter TRK_W    = 6,
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    // pass in stage D
    input wire                           pass_valid,
    input wire [        `CHX_PASS_W-1:0] pass_kind,
    input wire [              TRK_W-1:0] pass_trk,
    // ALLOWRETRY and PCRDTYPE matter only to ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `CHX_REQ_W-1:0] pass_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_WAYS*`CHX_DIR_W-1:0] entries,
    input wire [           NUM_WAYS-1:0] ue_ways,
    input wire [        `CHX_PLRU_W-1:0] plru,
    input wire                           hit,
    input wire [              WAY_W-1:0] hit_way,
    input wire                           quar_hit,

    // set under rebuild
    input wire             reb_active,
    input wire [SET_W-1:0] reb_set,
    input wire             reb_ready,

    // lookup answers
    input wire                  cam_chain,
    input wire [     TRK_W-1:0] cam_tail,
    input wire [  NUM_WAYS-1:0] busy_ways,
    input wire                  ev_avail,
    input wire [     TRK_W-1:0] ev_idx,
    input wire                  wbq_hit,
    input wire [`CHX_WBQ_W-1:0] wbq_idx,
    input wire                  rdq_hit,
    input wire [`CHX_RDQ_W-1:0] rdq_idx,
    input wire                  excl_hold,

    // decision
    output wire                   d_valid,
    output wire [      TRK_W-1:0] d_trk,
    output reg  [ `CHX_ACT_W-1:0] d_action,
    output wire [      TRK_W-1:0] d_tail,
    output wire [ `CHX_WBQ_W-1:0] d_wbq,
    output wire [ `CHX_RDQ_W-1:0] d_rdq,
    output wire [      SET_W-1:0] d_set,
    output reg  [      WAY_W-1:0] d_way,
    output reg                    d_way_valid,
    output reg  [`CHX_PLAN_W-1:0] d_plan,
    output wire                   d_ev_valid,
    output wire [      TRK_W-1:0] d_ev_trk,
    output wire [`CHX_LINE_W-1:0] d_ev_line,
    output wire [`CHX_PRES_W-1:0] d_ev_tgt,
    output wire                   d_snp_valid,
    output wire [ `CHX_SNP_W-1:0] d_snp_flit,
    output wire                   d_ar_valid,
    output wire [      TRK_W-1:0] d_ar_trk,
    output reg  [  `CHX_MV_W-1:0] d_ar_rec,
    output wire                   broadcast,
    output wire                   d_park,
    output wire                   reb_clear,

    // new row
    output reg  [NUM_WAYS*`CHX_DIR_W-1:0] wr_entries,
    output wire [        `CHX_PLRU_W-1:0] wr_plru
);

  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;

  // request fields
  wire [`CHX_REQ_OP_W-1:0] opcode = pass_req[`CHX_REQ_OPCODE];
  wire [`CHX_AGENT_W-1:0] srcid = pass_req[`CHX_REQ_SRCID];
  wire [`CHX_TXNID_W-1:0] txnid = pass_req[`CHX_REQ_TXNID];
  wire [`CHX_LINE_W-1:0] line = pass_req[`CHX_REQ_ADDR];
  wire excl = pass_req[`CHX_REQ_EXCL];
  wire order = pass_req[`CHX_REQ_ORDER];
  wire [`CHX_TAG_W-1:0] tag = line[`CHX_LINE_TAG];

  wire is_request = pass_valid & ((pass_kind == `CHX_PASS_NEW) | (pass_kind == `CHX_PASS_REPLAY));
  wire is_sweep = pass_valid & (pass_kind == `CHX_PASS_SWEEP);
  wire is_scrub = pass_valid & (pass_kind == `CHX_PASS_SCRUB);

  wire op_read_shared = (opcode == `CHX_OP_READ_SHARED);
  wire op_read_unique = (opcode == `CHX_OP_READ_UNIQUE);
  wire op_clean_unique = (opcode == `CHX_OP_CLEAN_UNIQUE);
  wire op_read_once = (opcode == `CHX_OP_READ_ONCE);
  wire op_write_back = (opcode == `CHX_OP_WRITE_BACK);
  wire op_evict = (opcode == `CHX_OP_EVICT);
  wire op_write_unique = (opcode == `CHX_OP_WRITE_UNIQUE);

  // request checks
  wire is_cluster = (srcid < `CHX_NUM_CLUSTERS);
  wire is_io = (srcid >= `CHX_NUM_CLUSTERS) & (srcid < `CHX_NUM_AGENTS);
  wire opcode_allowed = (is_cluster & (op_read_shared | op_read_unique | op_clean_unique
                                       | op_write_back | op_evict))
                      | (is_io & (op_read_once | op_write_unique));
  wire slice_ok = (line[`CHX_LINE_SLICE] == SLICE_ID[`CHX_BANK_W-1:0]);
  wire request_error = ~opcode_allowed | ~slice_ok;

  // set under rebuild
  wire [SET_W-1:0] pass_set = line[SET_LSB+:SET_W];
  wire rebuild_set = reb_active & (pass_set == reb_set);
  wire park = is_request & ~request_error & ~op_write_back & ~op_evict & rebuild_set;
  wire clear = is_scrub & reb_ready & rebuild_set;

  // hit entry
  wire [`CHX_DIR_W-1:0] hit_entry = entries[hit_way*`CHX_DIR_W+:`CHX_DIR_W];
  wire [`CHX_PRES_W-1:0] hit_pres = hit_entry[`CHX_DIR_PRES];
  wire [`CHX_OWNER_W-1:0] hit_owner = hit_entry[`CHX_DIR_OWNER];
  wire [`CHX_DIR_ST_W-1:0] hit_state = hit_entry[`CHX_DIR_STATE];

  wire [`CHX_PRES_W-1:0] req_bit = is_cluster ? (8'd1 << srcid[`CHX_OWNER_W-1:0]) : 8'd0;
  wire [`CHX_PRES_W-1:0] holders = hit ? hit_pres : {`CHX_PRES_W{1'b0}};
  wire [`CHX_PRES_W-1:0] others = holders & ~req_bit;
  wire req_present = |(holders & req_bit);
  wire others_any = |others;
  wire others_several = |(others & (others - 1'b1));

  // forwarder: the owner if it is among the others, else the lowest other
  wire [`CHX_PRES_W-1:0] lowest_other = others & (~others + 1'b1);
  wire [`CHX_PRES_W-1:0] owner_bit = 8'd1 << hit_owner;
  wire [`CHX_PRES_W-1:0] forwarder = |(others & owner_bit) ? owner_bit : lowest_other;
  reg [`CHX_OWNER_W-1:0] forwarder_id;
  integer agent;

  always @* begin
    forwarder_id = {`CHX_OWNER_W{1'b0}};
    for (agent = 0; agent < `CHX_PRES_W; agent = agent + 1) begin
      if (forwarder[agent]) forwarder_id = agent[`CHX_OWNER_W-1:0];
    end
  end

  // exclusives
  wire excl_read = excl & (op_read_shared | op_read_once);
  wire excl_store = excl & (op_clean_unique | op_write_unique);
  // An exclusive CleanUnique from an absent requester would need data, so it fails.
  wire excl_fail = excl_store & (~excl_hold | (op_clean_unique & ~req_present));
  wire [`CHX_ERR_W-1:0] done_err = excl_store ? `CHX_ERR_EXOK : `CHX_ERR_OK;

  // The line may sit in a bad way with a corrupt tag, so a miss cannot be trusted.
  wire any_ue = |ue_ways;
  wire quarantined = any_ue | quar_hit;
  assign broadcast = is_request & ~request_error & ~park & ~excl_fail & ~hit & quarantined;

  // A WriteBack writes memory only for a requester that is present, or counted present on a
  // quarantined miss. One that writes nothing must leave other agents' monitors alone too.
  wire write_back_writes = op_write_back & (req_present | broadcast);

  // allocation on a miss
  wire read_unique_path = op_read_unique | (op_clean_unique & ~req_present);
  wire allocate = ~hit & ~quarantined & ~excl_fail & (op_read_shared | read_unique_path);

  reg [NUM_WAYS-1:0] valid_ways;
  integer way_index;

  always @* begin
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin
      valid_ways[way_index] = (entries[way_index*`CHX_DIR_W+`CHX_DIR_W-2+:`CHX_DIR_ST_W]
                               != `CHX_DIR_INVALID) & ~ue_ways[way_index];
    end
  end

  wire [NUM_WAYS-1:0] eligible = ~busy_ways;
  // An invalid way holds no line to protect, so it is taken even when a live transaction still
  // records it.
  wire [NUM_WAYS-1:0] free_ways = ~valid_ways;
  wire                free_any = |free_ways;
  reg  [   WAY_W-1:0] free_way;

  always @* begin
    free_way = {WAY_W{1'b0}};
    for (way_index = NUM_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
      if (free_ways[way_index]) free_way = way_index[WAY_W-1:0];
    end
  end

  wire [      WAY_W-1:0] plru_victim;
  wire                   plru_victim_valid;
  reg                    touch;
  wire [      WAY_W-1:0] touch_way;
  wire [`CHX_PLRU_W-1:0] plru_touched;

  chx_plru u_plru (
      .plru        (plru),
      .eligible    (eligible),
      .touch_valid (touch),
      .touch_way   (touch_way),
      .victim      (plru_victim),
      .victim_valid(plru_victim_valid),
      .plru_next   (plru_touched)
  );

  wire [      WAY_W-1:0] alloc_way = free_any ? free_way : plru_victim;
  wire                   evict = allocate & ~free_any & plru_victim_valid;
  wire                   no_way = allocate & ~free_any & ~plru_victim_valid;
  wire [ `CHX_TAG_W-1:0] victim_tag = entries[plru_victim*`CHX_DIR_W+:`CHX_TAG_W];
  wire [`CHX_PRES_W-1:0] victim_pres = entries[plru_victim*`CHX_DIR_W+`CHX_TAG_W+:`CHX_PRES_W];

  assign touch_way = hit ? hit_way : alloc_way;

  // action
  always @* begin
    if (!is_request) d_action = `CHX_ACT_NONE;
    else if (request_error) d_action = `CHX_ACT_ERROR;
    else if (park) d_action = `CHX_ACT_REPLAY;
    else if (cam_chain) d_action = `CHX_ACT_CHAIN;
    else if (wbq_hit) d_action = `CHX_ACT_WAIT_WR;
    else if (rdq_hit) d_action = `CHX_ACT_WAIT_RD;
    else if (no_way || (evict && !ev_avail)) d_action = `CHX_ACT_REPLAY;
    else d_action = `CHX_ACT_RUN;
  end

  wire                     run = is_request & (d_action == `CHX_ACT_RUN);

  // directory transition and plan
  reg  [   `CHX_DIR_W-1:0] new_entry;
  reg                      write_entry;
  reg  [`CHX_SNP_OP_W-1:0] snoop_op;
  reg  [  `CHX_PRES_W-1:0] removed_pres;
  reg  [ `CHX_OWNER_W-1:0] removed_owner;
  wire [  `CHX_PRES_W-1:0] all_clusters = {`CHX_PRES_W{1'b1}} & ~req_bit;
  wire [   `CHX_DIR_W-1:0] own_entry = {`CHX_DIR_UNIQUE, srcid[`CHX_OWNER_W-1:0], req_bit, tag};

  always @* begin
    removed_pres  = hit_pres & ~req_bit;
    removed_owner = hit_owner;
    for (agent = `CHX_PRES_W - 1; agent >= 0; agent = agent - 1) begin
      if (removed_pres[agent]) removed_owner = agent[`CHX_OWNER_W-1:0];
    end
  end

  always @* begin
    d_plan      = {`CHX_PLAN_W{1'b0}};
    new_entry   = hit_entry;
    write_entry = 1'b0;
    snoop_op    = `CHX_SNP_SHARED_FWD;
    touch       = 1'b0;

    if (request_error) begin
      d_plan[`CHX_PLAN_RSP_NOW] = 1'b1;
      d_plan[`CHX_PLAN_RSP_OP]  = `CHX_RSP_COMP;
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_I;
      d_plan[`CHX_PLAN_ERR]     = `CHX_ERR_FAULT;

    end else if (excl_fail && op_clean_unique) begin
      d_plan[`CHX_PLAN_RSP_NOW] = 1'b1;
      d_plan[`CHX_PLAN_RSP_OP]  = `CHX_RSP_COMP;
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_I;
      d_plan[`CHX_PLAN_ERR]     = `CHX_ERR_EXFAIL;
      d_plan[`CHX_PLAN_COMPACK] = 1'b1;

    end else if (excl_fail) begin
      // failed WriteUnique: data taken and dropped
      d_plan[`CHX_PLAN_RSP_NOW]    = 1'b1;
      d_plan[`CHX_PLAN_RSP_OP]     = `CHX_RSP_DBID_RESP;
      d_plan[`CHX_PLAN_STATE]      = `CHX_ST_I;
      d_plan[`CHX_PLAN_ERR]        = `CHX_ERR_EXFAIL;
      d_plan[`CHX_PLAN_DATA_IN]    = 1'b1;
      d_plan[`CHX_PLAN_COMP_AFTER] = 1'b1;
      d_plan[`CHX_PLAN_COMPACK]    = order;

    end else if (op_read_shared) begin
      d_plan[`CHX_PLAN_COMPACK] = 1'b1;
      d_plan[`CHX_PLAN_ERR]     = done_err;
      d_plan[`CHX_PLAN_MON_SET] = excl_read;
      touch                     = run & (hit | allocate);
      if (broadcast) begin
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = all_clusters;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        d_plan[`CHX_PLAN_STATE]       = `CHX_ST_S;
      end else if (!others_any) begin
        d_plan[`CHX_PLAN_MEMRD]   = 1'b1;
        d_plan[`CHX_PLAN_STATE]   = `CHX_ST_E;
        d_plan[`CHX_PLAN_MON_CLR] = 1'b1;
        new_entry                 = own_entry;
        write_entry               = 1'b1;
      end else begin
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = forwarder;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        d_plan[`CHX_PLAN_STATE]       = `CHX_ST_S;
        new_entry[`CHX_DIR_PRES]      = hit_pres | req_bit;
        if (hit_state == `CHX_DIR_UNIQUE) begin
          new_entry[`CHX_DIR_STATE] = `CHX_DIR_OWNED;
          new_entry[`CHX_DIR_OWNER] = forwarder_id;
        end
        write_entry = 1'b1;
      end

    end else if (read_unique_path) begin
      d_plan[`CHX_PLAN_COMPACK] = 1'b1;
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_E;
      d_plan[`CHX_PLAN_ERR]     = done_err;
      d_plan[`CHX_PLAN_MON_CLR] = 1'b1;
      touch                     = run & (hit | allocate);
      snoop_op                  = `CHX_SNP_UNIQUE_FWD;
      if (broadcast) begin
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = all_clusters;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
      end else if (!others_any) begin
        d_plan[`CHX_PLAN_MEMRD] = 1'b1;
        new_entry = own_entry;
        write_entry = 1'b1;
      end else if (!others_several) begin
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = others;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        new_entry                     = own_entry;
        write_entry                   = 1'b1;
      end else begin
        snoop_op                      = `CHX_SNP_INVALID;
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = others & ~forwarder;
        d_plan[`CHX_PLAN_SNP2]        = 1'b1;
        d_plan[`CHX_PLAN_SNP2_OP]     = `CHX_SNP_UNIQUE_FWD;
        d_plan[`CHX_PLAN_SNP2_TGT]    = forwarder;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        new_entry                     = own_entry;
        write_entry                   = 1'b1;
      end

    end else if (op_clean_unique) begin
      d_plan[`CHX_PLAN_COMPACK] = 1'b1;
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_E;
      d_plan[`CHX_PLAN_RSP_OP]  = `CHX_RSP_COMP;
      d_plan[`CHX_PLAN_ERR]     = done_err;
      d_plan[`CHX_PLAN_MON_CLR] = 1'b1;
      touch                     = run;
      new_entry                 = own_entry;
      write_entry               = 1'b1;
      if (others_any) begin
        snoop_op                     = `CHX_SNP_INVALID;
        d_plan[`CHX_PLAN_SNP1]       = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]   = others;
        d_plan[`CHX_PLAN_COMP_AFTER] = 1'b1;
      end else begin
        d_plan[`CHX_PLAN_RSP_NOW] = 1'b1;
      end

    end else if (op_read_once) begin
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_I;
      d_plan[`CHX_PLAN_ERR]     = done_err;
      d_plan[`CHX_PLAN_MON_SET] = excl_read;
      snoop_op                  = `CHX_SNP_ONCE_FWD;
      touch                     = run & hit;
      // An exclusive read must not leave another agent unique, so a possible owner is downgraded.
      if (broadcast) begin
        if (excl) snoop_op = `CHX_SNP_SHARED_FWD;
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = all_clusters;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
      end else if (!others_any) begin
        d_plan[`CHX_PLAN_MEMRD] = 1'b1;
      end else begin
        d_plan[`CHX_PLAN_SNP1]        = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT]    = forwarder;
        d_plan[`CHX_PLAN_SNP1_FWD]    = 1'b1;
        d_plan[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        if (excl && hit_state == `CHX_DIR_UNIQUE) begin
          snoop_op = `CHX_SNP_SHARED_FWD;
          new_entry[`CHX_DIR_STATE] = `CHX_DIR_OWNED;
          new_entry[`CHX_DIR_OWNER] = forwarder_id;
          write_entry = 1'b1;
        end
      end

    end else if (op_write_back || op_evict) begin
      d_plan[`CHX_PLAN_RSP_NOW] = 1'b1;
      d_plan[`CHX_PLAN_RSP_OP]  = op_write_back ? `CHX_RSP_COMP_DBID_RESP : `CHX_RSP_COMP;
      d_plan[`CHX_PLAN_STATE]   = `CHX_ST_I;
      d_plan[`CHX_PLAN_DATA_IN] = op_write_back;
      d_plan[`CHX_PLAN_MEMWR]   = write_back_writes;
      d_plan[`CHX_PLAN_MON_CLR] = write_back_writes;
      if (req_present) begin
        write_entry = 1'b1;
        new_entry[`CHX_DIR_PRES] = removed_pres;
        if (removed_pres == {`CHX_PRES_W{1'b0}}) begin
          new_entry = {`CHX_DIR_W{1'b0}};
        end else if (hit_owner == srcid[`CHX_OWNER_W-1:0]) begin
          new_entry[`CHX_DIR_OWNER] = removed_owner;
          new_entry[`CHX_DIR_STATE] = `CHX_DIR_SHARED;
        end
      end

    end else if (op_write_unique) begin
      d_plan[`CHX_PLAN_RSP_NOW]    = 1'b1;
      d_plan[`CHX_PLAN_RSP_OP]     = `CHX_RSP_DBID_RESP;
      d_plan[`CHX_PLAN_STATE]      = `CHX_ST_I;
      d_plan[`CHX_PLAN_DATA_IN]    = 1'b1;
      d_plan[`CHX_PLAN_COMP_AFTER] = 1'b1;
      d_plan[`CHX_PLAN_MEMWR]      = 1'b1;
      d_plan[`CHX_PLAN_COMPACK]    = order;
      d_plan[`CHX_PLAN_ERR]        = done_err;
      d_plan[`CHX_PLAN_MON_CLR]    = 1'b1;
      snoop_op                     = `CHX_SNP_INVALID;
      if (broadcast) begin
        d_plan[`CHX_PLAN_SNP1]     = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT] = all_clusters;
      end else if (others_any) begin
        d_plan[`CHX_PLAN_SNP1]     = 1'b1;
        d_plan[`CHX_PLAN_SNP1_TGT] = others;
        new_entry                  = {`CHX_DIR_W{1'b0}};
        write_entry                = 1'b1;
      end
    end
  end

  // way used by the transaction
  always @* begin
    d_way       = hit ? hit_way : alloc_way;
    // A waiting or chained pass reports its hit way as well, so that its line, which is already
    // in the line CAM, can be kept out of victim choice.
    d_way_valid = is_request & ~request_error & ~park & (hit | (run & allocate));
  end

  // new row: bad ways invalid, then the pass's own entry
  always @* begin
    wr_entries = entries;
    for (way_index = 0; way_index < NUM_WAYS; way_index = way_index + 1) begin
      if (is_sweep || clear || ue_ways[way_index]) begin
        wr_entries[way_index*`CHX_DIR_W+:`CHX_DIR_W] = {`CHX_DIR_W{1'b0}};
      end
    end
    if (run && write_entry && !broadcast) begin
      wr_entries[d_way*`CHX_DIR_W+:`CHX_DIR_W] = new_entry;
    end
  end

  assign wr_plru = (is_sweep | clear) ? {`CHX_PLRU_W{1'b0}} : (run ? plru_touched : plru);

  // decision outputs
  assign d_valid = is_request;
  assign d_trk = pass_trk;
  assign d_tail = cam_tail;
  assign d_park = park;
  assign reb_clear = clear;
  assign d_wbq = wbq_idx;
  assign d_rdq = rdq_idx;
  assign d_set = pass_set;

  assign d_ev_valid = run & evict;
  assign d_ev_trk = ev_idx;
  assign d_ev_line = {victim_tag, line[`CHX_LINE_SET], line[`CHX_LINE_SLICE]};
  assign d_ev_tgt = victim_pres;

  assign d_snp_valid = run & d_plan[`CHX_PLAN_SNP1];
  // only a forwarding snoop names the requester
  assign d_snp_flit = {
    line,
    txnid & {`CHX_TXNID_W{d_plan[`CHX_PLAN_SNP1_FWD]}},
    srcid & {`CHX_AGENT_W{d_plan[`CHX_PLAN_SNP1_FWD]}},
    {{(`CHX_TXNID_W - TRK_W) {1'b0}}, pass_trk},
    d_plan[`CHX_PLAN_SNP1_TGT],
    snoop_op
  };

  assign d_ar_valid = run & d_plan[`CHX_PLAN_MEMRD];
  assign d_ar_trk = pass_trk;

  // fields that the read queue keeps after the move
  always @* begin
    d_ar_rec = {`CHX_MV_W{1'b0}};
    d_ar_rec[`CHX_MV_LINE] = line;
    d_ar_rec[`CHX_MV_WAY] = d_way;
    d_ar_rec[`CHX_MV_WAY_VALID] = d_way_valid;
    d_ar_rec[`CHX_MV_AGENT] = srcid;
    d_ar_rec[`CHX_MV_TXNID] = txnid;
    d_ar_rec[`CHX_MV_STATE] = d_plan[`CHX_PLAN_STATE];
    d_ar_rec[`CHX_MV_ACK] = d_plan[`CHX_PLAN_COMPACK];
  end

endmodule

// Directory-row proof harness: stage D on any row that meets the directory invariants, with a
// stage-M lookup computed from that row and every other input free

`include "chx_defines.vh"

module fv_dir_row #(
    parameter TRK_W    = 3,
    parameter SET_W    = 2,
    parameter NUM_WAYS = 16,
    parameter WAY_W    = 4
) (
    input wire                           clk,
    input wire                           pass_valid,
    input wire [        `CHX_PASS_W-1:0] pass_kind,
    input wire [              TRK_W-1:0] pass_trk,
    input wire [         `CHX_REQ_W-1:0] pass_req,
    input wire [NUM_WAYS*`CHX_DIR_W-1:0] entries,
    input wire [           NUM_WAYS-1:0] ue_ways,
    input wire [        `CHX_PLRU_W-1:0] plru,
    input wire                           quar_hit,
    input wire                           reb_active,
    input wire [              SET_W-1:0] reb_set,
    input wire                           reb_ready,
    input wire                           cam_chain,
    input wire [              TRK_W-1:0] cam_tail,
    input wire [           NUM_WAYS-1:0] busy_ways,
    input wire                           ev_avail,
    input wire [              TRK_W-1:0] ev_idx,
    input wire                           wbq_hit,
    input wire [         `CHX_WBQ_W-1:0] wbq_idx,
    input wire                           rdq_hit,
    input wire [         `CHX_RDQ_W-1:0] rdq_idx,
    input wire                           excl_hold
);

  localparam DIR_W = `CHX_DIR_W;

  // stage M lookup of the line's tag, as the pipeline makes it
  wire    [`CHX_LINE_W-1:0] line = pass_req[`CHX_REQ_ADDR];
  wire    [ `CHX_TAG_W-1:0] line_tag = line[`CHX_LINE_TAG];
  reg     [   NUM_WAYS-1:0] match;
  reg                       hit;
  reg     [      WAY_W-1:0] hit_way;
  integer                   way;

  always @* begin
    for (way = 0; way < NUM_WAYS; way = way + 1) begin
      match[way] = ~ue_ways[way] & (entries[way*DIR_W+`CHX_TAG_W+`CHX_PRES_W+`CHX_OWNER_W+:2] != 2'd0)
                 & (entries[way*DIR_W+:`CHX_TAG_W] == line_tag);
    end
    hit = |match;
    hit_way = {WAY_W{1'b0}};
    for (way = NUM_WAYS - 1; way >= 0; way = way - 1) begin
      if (match[way]) hit_way = way[WAY_W-1:0];
    end
  end

  wire                           d_valid;
  wire [              TRK_W-1:0] d_trk;
  wire [         `CHX_ACT_W-1:0] d_action;
  wire [              TRK_W-1:0] d_tail;
  wire [         `CHX_WBQ_W-1:0] d_wbq;
  wire [              SET_W-1:0] d_set;
  wire [              WAY_W-1:0] d_way;
  wire                           d_way_valid;
  wire [        `CHX_PLAN_W-1:0] d_plan;
  wire                           d_ev_valid;
  wire [              TRK_W-1:0] d_ev_trk;
  wire [        `CHX_LINE_W-1:0] d_ev_line;
  wire [        `CHX_PRES_W-1:0] d_ev_tgt;
  wire                           d_snp_valid;
  wire [         `CHX_SNP_W-1:0] d_snp_flit;
  wire                           d_ar_valid;
  wire [              TRK_W-1:0] d_ar_trk;
  wire [          `CHX_MV_W-1:0] d_ar_rec;
  wire [         `CHX_RDQ_W-1:0] d_rdq;
  wire                           broadcast;
  wire                           d_park;
  wire                           reb_clear;
  wire [NUM_WAYS*`CHX_DIR_W-1:0] wr_entries;
  wire [        `CHX_PLRU_W-1:0] wr_plru;

  chx_sf_decide #(
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_decide (
      .pass_valid (pass_valid),
      .pass_kind  (pass_kind),
      .pass_trk   (pass_trk),
      .pass_req   (pass_req),
      .entries    (entries),
      .ue_ways    (ue_ways),
      .plru       (plru),
      .hit        (hit),
      .hit_way    (hit_way),
      .quar_hit   (quar_hit),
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
      .d_rdq      (d_rdq),
      .broadcast  (broadcast),
      .d_park     (d_park),
      .reb_clear  (reb_clear),
      .wr_entries (wr_entries),
      .wr_plru    (wr_plru)
  );

  fv_dir_row_check #(
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_check (
      .clk       (clk),
      .pass_valid(pass_valid),
      .pass_kind (pass_kind),
      .pass_req  (pass_req),
      .entries   (entries),
      .ue_ways   (ue_ways),
      .hit       (hit),
      .hit_way   (hit_way),
      .d_action  (d_action),
      .d_way     (d_way),
      .d_plan    (d_plan),
      .d_ev_valid(d_ev_valid),
      .d_ev_tgt  (d_ev_tgt),
      .broadcast (broadcast),
      .reb_clear (reb_clear),
      .wr_entries(wr_entries)
  );

endmodule

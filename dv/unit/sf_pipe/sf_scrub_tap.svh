// Scrub passes join the ingress's passes here, in cycles where the ingress issues nothing

wire                             ing_iss_valid;
wire  [         `CHX_PASS_W-1:0] ing_iss_kind;
wire  [               TRK_W-1:0] ing_iss_trk;
wire  [          `CHX_REQ_W-1:0] ing_iss_req;
wire                             ing_ram_rd_en;
wire  [         `CHX_BANK_W-1:0] ing_ram_rd_bank;
wire  [        `CHX_INDEX_W-1:0] ing_ram_rd_index;
logic                            excl_hold;
bit                              excl_hold_clean = 0;
wire  [     `CHX_QUAR_DEPTH-1:0] quar_valid;
wire  [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set;
wire  [     `CHX_QUAR_DEPTH-1:0] quar_rebuild;
wire                             ev_quar_overflow;

// scrubber and its stage I stand-in
logic                            scrub_en = 0;
logic [                    15:0] scrub_interval = 0;
bit                              scrub_gate = 0;
wire                             tap_scrub_req;
wire  [               SET_W-1:0] tap_scrub_set;
logic                            tap_scrub_take;
logic [                     7:0] hist_valid = '0;
logic [               SET_W-1:0] hist_set           [8];
wire  [         `CHX_LINE_W-1:0] tap_scrub_line = {22'd0, 10'(tap_scrub_set), 2'(SLICE_ID)};

chx_scrub #(
    .NUM_SETS(NUM_SETS),
    .SET_W   (SET_W)
) u_scrub (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_scrub_en      (scrub_en),
    .cfg_scrub_interval(scrub_interval),
    .reb_ready         (reb_ready),
    .reb_set           (reb_set),
    .scrub_req         (tap_scrub_req),
    .scrub_set         (tap_scrub_set),
    .scrub_take        (tap_scrub_take)
);

// The test opens the gate only while no request is queued, so the ingress never issues into
// the set or bank slot of a scrub pass it does not know about.
always_comb begin
  tap_scrub_take = tap_scrub_req && scrub_gate && !ing_iss_valid
             && !(hist_valid[0] && hist_set[0] == tap_scrub_set)
             && !(hist_valid[6] && hist_set[6][1:0] == tap_scrub_set[1:0]);
end

always @(posedge clk) begin
  hist_valid  <= {hist_valid[6:0], iss_valid & rst_n};
  hist_set[0] <= SET_W'(iss_req[`CHX_REQ_ADDR] >> 2);
  for (int i = 1; i < 8; i++) hist_set[i] <= hist_set[i-1];
end

assign iss_valid    = ing_iss_valid | tap_scrub_take;
assign iss_kind     = tap_scrub_take ? `CHX_PASS_SCRUB : ing_iss_kind;
assign iss_trk      = tap_scrub_take ? '0 : ing_iss_trk;
assign iss_req      = tap_scrub_take ? {{(`CHX_REQ_W - 16 - `CHX_LINE_W) {1'b0}}, tap_scrub_line, 16'd0}
                                 : ing_iss_req;
assign ram_rd_en    = ing_ram_rd_en | tap_scrub_take;
assign ram_rd_bank  = tap_scrub_take ? tap_scrub_set[1:0] : ing_ram_rd_bank;
assign ram_rd_index = tap_scrub_take ? 8'(tap_scrub_set >> 2) : ing_ram_rd_index;

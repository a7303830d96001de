// Read-data buffer between the AXI R channel and CompData, with RREADY accounting.
//
// A first beat may leave only once its second beat is in, so an error on either beat can be put
// on both CompData beats, and a second beat leaves only after its first. The oldest entry that may
// leave goes first, so a line still waiting for its second beat never blocks a complete one.
// RREADY reaches the port three cycles after we decide it and a beat lands in the cycle it is at
// the port, so RREADY is asserted only while there is room for every beat that the RREADY cycles
// already on their way could bring.

`include "chx_defines.vh"

module chx_axi_rdata #(
    parameter DEPTH = `CHX_RDATA_FIFO,
    parameter TRK_W = 6,
    parameter RID_W = `CHX_ARID_W
) (
    input wire clk,
    input wire rst_n,

    input wire                   push_valid,
    input wire [      RID_W-1:0] push_rid,
    input wire [      TRK_W-1:0] push_trk,
    input wire                   push_last,
    input wire [`CHX_DATA_W-1:0] push_data,
    input wire                   push_err,

    output reg                    rdf_valid,
    output reg  [      TRK_W-1:0] rdf_trk,
    output reg                    rdf_beat,
    output reg  [`CHX_DATA_W-1:0] rdf_data,
    output reg                    rdf_err,
    input  wire                   rdf_pop,

    input  wire enable,
    output wire rready
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W:0] LIMIT = DEPTH;
  localparam [CNT_W-1:0] FULL = DEPTH;

  // entries
  reg     [      DEPTH-1:0] valid_reg;
  reg     [      DEPTH-1:0] beat_reg;
  reg     [      DEPTH-1:0] leave_reg;
  reg     [      DEPTH-1:0] paired_reg;
  reg     [      DEPTH-1:0] err_reg;
  reg     [      RID_W-1:0] rid_reg    [0:DEPTH-1];
  reg     [      TRK_W-1:0] trk_reg    [0:DEPTH-1];
  reg     [`CHX_DATA_W-1:0] data_reg   [0:DEPTH-1];
  reg     [      PTR_W-1:0] partner_reg[0:DEPTH-1];
  reg     [      DEPTH-1:0] older_reg  [0:DEPTH-1];
  reg     [      CNT_W-1:0] count_reg;
  integer                   entry;
  integer                   other;

  // free entry
  reg     [      PTR_W-1:0] free_entry;

  always @* begin
    free_entry = {PTR_W{1'b0}};
    for (entry = DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (!valid_reg[entry]) begin
        free_entry = entry[PTR_W-1:0];
      end
    end
  end

  // partner of an arriving second beat
  reg [DEPTH-1:0] partner;
  reg [PTR_W-1:0] partner_entry;

  always @* begin
    partner_entry = {PTR_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      partner[entry] = push_valid & push_last & valid_reg[entry] & ~beat_reg[entry] &
          ~paired_reg[entry] & (rid_reg[entry] == push_rid);
      if (partner[entry]) begin
        partner_entry = entry[PTR_W-1:0];
      end
    end
  end

  // A full buffer of first beats that all wait for their partners could only happen with read
  // data interleaved across eight IDs. They may then leave alone to avoid a deadlock, and each
  // carries only its own error status.
  wire [DEPTH-1:0] may_leave = valid_reg & leave_reg;
  wire stuck = (count_reg == FULL) & ~|may_leave;
  wire [DEPTH-1:0] candidate = stuck ? valid_reg : may_leave;

  // oldest candidate
  reg [DEPTH-1:0] oldest;
  reg [PTR_W-1:0] pick;

  always @* begin
    pick = {PTR_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      oldest[entry] = candidate[entry];
      for (other = 0; other < DEPTH; other = other + 1) begin
        if (candidate[other] && older_reg[other][entry]) begin
          oldest[entry] = 1'b0;
        end
      end
      if (oldest[entry]) begin
        pick = entry[PTR_W-1:0];
      end
    end
    rdf_valid = |candidate;
    rdf_trk   = trk_reg[pick];
    rdf_beat  = beat_reg[pick];
    rdf_data  = data_reg[pick];
    rdf_err   = err_reg[pick];
  end

  wire pick_paired = paired_reg[pick];
  wire [PTR_W-1:0] pick_partner = partner_reg[pick];
  wire release_partner = rdf_pop & ~beat_reg[pick] & pick_paired;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {DEPTH{1'b0}};
      beat_reg   <= {DEPTH{1'b0}};
      leave_reg  <= {DEPTH{1'b0}};
      paired_reg <= {DEPTH{1'b0}};
      err_reg    <= {DEPTH{1'b0}};
    end else begin
      if (rdf_pop) begin
        valid_reg[pick] <= 1'b0;
      end
      if (release_partner) begin
        leave_reg[pick_partner] <= 1'b1;
      end
      if (|partner) begin
        paired_reg[partner_entry] <= 1'b1;
        leave_reg[partner_entry]  <= 1'b1;
        err_reg[partner_entry]    <= err_reg[partner_entry] | push_err;
      end
      if (push_valid) begin
        valid_reg[free_entry]  <= 1'b1;
        beat_reg[free_entry]   <= push_last;
        paired_reg[free_entry] <= 1'b0;
        err_reg[free_entry]    <= push_err;

        // a second beat whose first beat has already left may go at once
        leave_reg[free_entry]  <= push_last & ~|partner;
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      rid_reg[free_entry]  <= push_rid;
      trk_reg[free_entry]  <= push_trk;
      data_reg[free_entry] <= push_data;
    end
    if (|partner) begin
      partner_reg[partner_entry] <= free_entry;
    end
  end

  // The newest entry is younger than every other one. Rows of free entries are never read.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        older_reg[entry] <= {DEPTH{1'b0}};
      end
    end else if (push_valid) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        older_reg[entry][free_entry] <= entry[PTR_W-1:0] != free_entry;
      end
      older_reg[free_entry] <= {DEPTH{1'b0}};
    end
  end

  // occupancy
  wire [CNT_W-1:0] count_next = count_reg + {{(CNT_W - 1) {1'b0}}, push_valid} -
      {{(CNT_W - 1) {1'b0}}, rdf_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  // RREADY accounting
  reg rready_reg;
  reg rready_d1_reg;
  reg rready_d2_reg;
  wire [CNT_W:0] committed = {1'b0, count_next} + {{CNT_W{1'b0}}, rready_reg} +
      {{CNT_W{1'b0}}, rready_d1_reg} + {{CNT_W{1'b0}}, rready_d2_reg};

  assign rready = rready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg    <= 1'b0;
      rready_d1_reg <= 1'b0;
      rready_d2_reg <= 1'b0;
    end else begin
      rready_reg    <= enable & (committed < LIMIT);
      rready_d1_reg <= rready_reg;
      rready_d2_reg <= rready_d1_reg;
    end
  end

endmodule

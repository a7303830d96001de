// R headers between the AXI R channel and CompData, with RREADY accounting.
//
// Every R beat accepted at the port takes the next slot of the shell's read-data FIFO, and we keep
// its header in the entry of the same number. A first beat may leave only once its second beat is
// in, so an error on either beat can be put on both CompData beats, and the oldest entry that may
// leave goes first. RREADY is asserted only while the free slots from the push pointer on cover
// every beat that the RREADY cycles already on their way could bring.

`include "chx_defines.vh"

module chx_axi_rdata #(
    parameter DEPTH = `CHX_RDATA_FIFO,
    parameter TRK_W = 6,
    parameter RID_W = `CHX_ARID_W
) (
    input wire clk,
    input wire rst_n,

    input wire             push_valid,
    input wire [RID_W-1:0] push_rid,
    input wire [TRK_W-1:0] push_trk,
    input wire             push_last,
    input wire             push_err,

    output reg                   rdf_valid,
    output reg  [     TRK_W-1:0] rdf_trk,
    output reg                   rdf_beat,
    output reg  [`CHX_RDF_W+1:0] rdf_slot,
    output reg                   rdf_err,
    input  wire                  rdf_pop,

    input  wire enable,
    output wire rready
);

  localparam PTR_W = `CHX_RDF_W;
  localparam CNT_W = PTR_W + 1;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_ENTRY[PTR_W-1:0];

  // entries, one per FIFO slot
  reg     [DEPTH-1:0] valid_reg;
  reg     [DEPTH-1:0] beat_reg;
  reg     [DEPTH-1:0] leave_reg;
  reg     [DEPTH-1:0] paired_reg;
  reg     [DEPTH-1:0] err_reg;
  reg     [      1:0] lap_reg                   [0:DEPTH-1];
  reg     [RID_W-1:0] rid_reg                   [0:DEPTH-1];
  reg     [TRK_W-1:0] trk_reg                   [0:DEPTH-1];
  reg     [PTR_W-1:0] partner_reg               [0:DEPTH-1];
  reg     [DEPTH-1:0] older_reg                 [0:DEPTH-1];
  reg     [CNT_W-1:0] count_reg;
  integer             entry;
  integer             other;

  // push pointer with its lap count, in Gray order 00 01 11 10
  reg     [PTR_W-1:0] push_ptr_reg;
  reg     [      1:0] push_lap_reg;
  wire    [PTR_W-1:0] free_entry = push_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ptr_reg <= {PTR_W{1'b0}};
      push_lap_reg <= 2'b00;
    end else if (push_valid) begin
      push_ptr_reg <= push_ptr_reg == LAST_SLOT ? {PTR_W{1'b0}} : push_ptr_reg + 1'b1;
      if (push_ptr_reg == LAST_SLOT) push_lap_reg <= {push_lap_reg[0], ~push_lap_reg[1]};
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

  // Free slots from the push pointer on. Entries leave out of order, so a free slot behind a
  // waiting one does not count.
  function [CNT_W-1:0] free_slots;
    input [DEPTH-1:0] valid;
    input [PTR_W-1:0] ptr;
    reg [2*DEPTH-1:0] ahead;
    reg open;
    integer slot;
    begin
      ahead = {valid, valid} >> ptr;
      open = 1'b1;
      free_slots = {CNT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        open = open & ~ahead[slot];
        free_slots = free_slots + {{(CNT_W - 1) {1'b0}}, open};
      end
    end
  endfunction

  wire [CNT_W-1:0] free_run = free_slots(valid_reg, push_ptr_reg);

  // The push pointer cannot pass an occupied slot. Once it reaches a first beat that still waits
  // for its partner and nothing else may leave, no R beat can come in, so the waiting beats leave
  // alone, oldest first, each with only its own error status. It takes seven R beats of other
  // reads between the two beats of one read.
  wire [DEPTH-1:0] may_leave = valid_reg & leave_reg;
  wire stuck = (free_run == {CNT_W{1'b0}}) & ~|may_leave;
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
    rdf_slot  = {lap_reg[pick], pick};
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
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        lap_reg[entry] <= 2'b00;
      end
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
        err_reg[free_entry]    <= push_err | (|partner & err_reg[partner_entry]);
        lap_reg[free_entry]    <= push_lap_reg;

        // a second beat whose first beat has already left may go at once
        leave_reg[free_entry]  <= push_last & ~|partner;
      end
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      rid_reg[free_entry] <= push_rid;
      trk_reg[free_entry] <= push_trk;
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

  // free slots once this cycle's push and pop are done
  wire [DEPTH-1:0] pop_sel = rdf_pop ? {{(DEPTH - 1) {1'b0}}, 1'b1} << pick : {DEPTH{1'b0}};
  wire [DEPTH-1:0] push_sel = push_valid ?
      {{(DEPTH - 1) {1'b0}}, 1'b1} << free_entry : {DEPTH{1'b0}};
  wire [PTR_W-1:0] ptr_next = push_valid ?
      (push_ptr_reg == LAST_SLOT ? {PTR_W{1'b0}} : push_ptr_reg + 1'b1) : push_ptr_reg;
  wire [CNT_W-1:0] free_run_next = free_slots((valid_reg & ~pop_sel) | push_sel, ptr_next);

  // RREADY accounting
  // RREADY reaches the port four cycles after we decide it, and an R handshake reaches us one
  // cycle after the port through the shell's input register, so the four RREADY cycles in the
  // delay line are exactly the handshakes not yet seen here. A slot freed by a pop in this cycle
  // is read from the FIFO in the compare cycle of its CompData, one cycle before the first R beat
  // that this cycle's RREADY can bring.
  reg rready_reg;
  reg rready_d1_reg;
  reg rready_d2_reg;
  reg rready_d3_reg;
  wire [CNT_W-1:0] in_flight = {{(CNT_W - 1) {1'b0}}, rready_reg} +
      {{(CNT_W - 1) {1'b0}}, rready_d1_reg} + {{(CNT_W - 1) {1'b0}}, rready_d2_reg} +
      {{(CNT_W - 1) {1'b0}}, rready_d3_reg};

  assign rready = rready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg    <= 1'b0;
      rready_d1_reg <= 1'b0;
      rready_d2_reg <= 1'b0;
      rready_d3_reg <= 1'b0;
    end else begin
      rready_reg    <= enable & (free_run_next > in_flight);
      rready_d1_reg <= rready_reg;
      rready_d2_reg <= rready_d1_reg;
      rready_d3_reg <= rready_d2_reg;
    end
  end

endmodule

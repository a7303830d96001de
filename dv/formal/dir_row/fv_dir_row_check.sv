// Directory-row invariants before and after stage D, as immediate assertions for the proof
// and as concurrent assertions for simulation

`include "chx_defines.vh"

module fv_dir_row_check #(
    parameter NUM_WAYS = 16,
    parameter WAY_W    = 4
) (
    input wire                           clk,
    input wire                           pass_valid,
    input wire [        `CHX_PASS_W-1:0] pass_kind,
    input wire [         `CHX_REQ_W-1:0] pass_req,
    input wire [NUM_WAYS*`CHX_DIR_W-1:0] entries,
    input wire [           NUM_WAYS-1:0] ue_ways,
    input wire                           hit,
    input wire [              WAY_W-1:0] hit_way,
    input wire [         `CHX_ACT_W-1:0] d_action,
    input wire [              WAY_W-1:0] d_way,
    input wire [        `CHX_PLAN_W-1:0] d_plan,
    input wire                           d_ev_valid,
    input wire [        `CHX_PRES_W-1:0] d_ev_tgt,
    input wire                           broadcast,
    input wire                           reb_clear,
    input wire [NUM_WAYS*`CHX_DIR_W-1:0] wr_entries
);

  localparam DIR_W = `CHX_DIR_W;

  wire [`CHX_LINE_W-1:0] line = pass_req[`CHX_REQ_ADDR];
  wire [ `CHX_TAG_W-1:0] line_tag = line[`CHX_LINE_TAG];

  // Directory invariants of one row. Ways with an uncorrectable error are left out of the row
  // read, because their contents are not trusted, and stage D writes them invalid.
  function automatic row_ok(input [NUM_WAYS*DIR_W-1:0] row, input [NUM_WAYS-1:0] skip);
    integer first;
    integer second;
    reg [DIR_W-1:0] entry;
    reg [DIR_W-1:0] other;
    reg valid;
    begin
      row_ok = 1'b1;
      for (first = 0; first < NUM_WAYS; first = first + 1) begin
        entry = row[first*DIR_W+:DIR_W];
        valid = ~skip[first] & (entry[`CHX_DIR_STATE] != `CHX_DIR_INVALID);
        // E and M: exactly one holder, the owner
        if (valid && entry[`CHX_DIR_STATE] == `CHX_DIR_UNIQUE
            && entry[`CHX_DIR_PRES] != (8'd1 << entry[`CHX_DIR_OWNER])) begin
          row_ok = 1'b0;
        end
        // every valid entry has a holder, and its owner is one of them
        if (valid && ((entry[`CHX_DIR_PRES] >> entry[`CHX_DIR_OWNER]) & 8'd1) == 8'd0) begin
          row_ok = 1'b0;
        end
        // no tag in two valid ways
        for (second = first + 1; second < NUM_WAYS; second = second + 1) begin
          other = row[second*DIR_W+:DIR_W];
          if (valid && !skip[second] && other[`CHX_DIR_STATE] != `CHX_DIR_INVALID
              && other[`CHX_DIR_TAG] == entry[`CHX_DIR_TAG]) begin
            row_ok = 1'b0;
          end
        end
      end
    end
  endfunction

  // request
  wire [`CHX_REQ_OP_W-1:0] opcode = pass_req[`CHX_REQ_OPCODE];
  wire [ `CHX_AGENT_W-1:0] srcid = pass_req[`CHX_REQ_SRCID];
  wire                     cluster = srcid < `CHX_NUM_CLUSTERS;
  wire                     run = d_action == `CHX_ACT_RUN;
  wire                     copy_wanted = (opcode == `CHX_OP_READ_SHARED)
                                       || (opcode == `CHX_OP_READ_UNIQUE)
                                       || (opcode == `CHX_OP_CLEAN_UNIQUE);
  wire                     copy_granted = run && cluster && copy_wanted && !broadcast
                                        && d_plan[`CHX_PLAN_ERR] != `CHX_ERR_EXFAIL;
  wire                     unique_granted = copy_granted
                                          && d_plan[`CHX_PLAN_STATE] == `CHX_ST_E;

  // the requester's entry in the new row
  reg                      listed;
  reg                      listed_unique;
  reg                      io_bit_added;
  reg                      other_way_changed;
  reg [DIR_W-1:0]          old_entry;
  reg [DIR_W-1:0]          new_entry;
  integer                  slot;

  always @* begin
    listed = 1'b0;
    listed_unique = 1'b0;
    io_bit_added = 1'b0;
    other_way_changed = 1'b0;
    for (slot = 0; slot < NUM_WAYS; slot = slot + 1) begin
      old_entry = entries[slot*DIR_W+:DIR_W];
      new_entry = wr_entries[slot*DIR_W+:DIR_W];
      if (new_entry[`CHX_DIR_STATE] != `CHX_DIR_INVALID && new_entry[`CHX_DIR_TAG] == line_tag
          && ((new_entry[`CHX_DIR_PRES] >> srcid[`CHX_OWNER_W-1:0]) & 8'd1) != 8'd0) begin
        listed = 1'b1;
        if (new_entry[`CHX_DIR_STATE] == `CHX_DIR_UNIQUE
            && new_entry[`CHX_DIR_OWNER] == srcid[`CHX_OWNER_W-1:0]) begin
          listed_unique = 1'b1;
        end
      end
      if (!cluster && (new_entry[`CHX_DIR_PRES] & ~old_entry[`CHX_DIR_PRES]) != 8'd0) begin
        io_bit_added = 1'b1;
      end
      if (slot[WAY_W-1:0] != d_way && !ue_ways[slot] && pass_kind != `CHX_PASS_SWEEP && !reb_clear
          && new_entry != old_entry) begin
        other_way_changed = 1'b1;
      end
    end
  end

  // holders dropped from the hit way must get a snoop that invalidates them
  wire [DIR_W-1:0] hit_before = entries[hit_way*DIR_W+:DIR_W];
  wire [DIR_W-1:0] hit_after = wr_entries[hit_way*DIR_W+:DIR_W];
  wire [`CHX_PRES_W-1:0] requester_bit = cluster ? 8'd1 << srcid[`CHX_OWNER_W-1:0] : 8'd0;
  wire [`CHX_PRES_W-1:0] dropped = hit_before[`CHX_DIR_PRES] & ~requester_bit
                                 & ~(hit_after[`CHX_DIR_STATE] != `CHX_DIR_INVALID
                                     ? hit_after[`CHX_DIR_PRES] : 8'd0);
  wire [`CHX_PRES_W-1:0] snooped = (d_plan[`CHX_PLAN_SNP1] ? d_plan[`CHX_PLAN_SNP1_TGT] : 8'd0)
                                 | (d_plan[`CHX_PLAN_SNP2] ? d_plan[`CHX_PLAN_SNP2_TGT] : 8'd0);
  wire hit_kept = !(pass_valid && run && hit) || ((dropped & ~snooped) == 8'd0);

  // a victim's holders all get the back-invalidation
  wire [DIR_W-1:0] victim_old = entries[d_way*DIR_W+:DIR_W];
  wire victim_kept = !d_ev_valid || d_ev_tgt == victim_old[`CHX_DIR_PRES];

`ifdef FORMAL
  always @(*) begin
    assume (row_ok(entries, ue_ways));
  end

  always @(*) begin
    a_row : assert (row_ok(wr_entries, {NUM_WAYS{1'b0}}));
    a_listed : assert (!copy_granted || listed);
    a_unique : assert (!unique_granted || listed_unique);
    a_no_io_bit : assert (!io_bit_added);
    a_other_ways : assert (!other_way_changed);
    a_hit_kept : assert (hit_kept);
    a_victim_kept : assert (victim_kept);
  end
`else
  wire entries_ok = row_ok(entries, ue_ways);

  a_row :
  assert property (@(posedge clk) entries_ok |-> row_ok(wr_entries, {NUM_WAYS{1'b0}}));

  a_listed :
  assert property (@(posedge clk) entries_ok && copy_granted |-> listed);

  a_unique :
  assert property (@(posedge clk) entries_ok && unique_granted |-> listed_unique);

  a_no_io_bit :
  assert property (@(posedge clk) entries_ok |-> !io_bit_added);

  a_other_ways :
  assert property (@(posedge clk) entries_ok |-> !other_way_changed);

  a_hit_kept :
  assert property (@(posedge clk) entries_ok |-> hit_kept);

  a_victim_kept :
  assert property (@(posedge clk) entries_ok |-> victim_kept);
`endif

endmodule

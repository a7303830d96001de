// Bound checker for the line-data buffer: the core rules it relies on, the reset sweep and the
// fixed latencies

`include "chx_defines.vh"

module chx_data_buf_sva #(
    parameter WR_LAT  = 3,
    parameter WRD_LAT = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fence,
    input logic                     sweep,
    input logic                     dbw_valid,
    input logic [   `CHX_DBL_W-1:0] dbw_line,
    input logic                     dbw_beat,
    input logic [              1:0] dbw_gen,
    input logic [`CHX_DB_WORDS-1:0] dbw_merge,
    input logic                     wrd_valid,
    input logic [   `CHX_DBL_W-1:0] wrd_line,
    input logic                     wrd_beat,
    input logic                     wq_valid,
    input logic                     wr_valid_reg,
    input logic [   `CHX_DBL_W-1:0] wr_line_reg,
    input logic [   `CHX_DBL_W-1:0] wr_line_copy_reg,
    input logic                     r_push,
    input logic                     md_valid,
    input logic [   `CHX_RDF_W+1:0] md_slot,
    input logic [   `CHX_RDF_W+1:0] fifo_push_ptr_reg,
    input logic [   `CHX_RDF_W+1:0] fifo_push_ptr_copy_reg,
    input logic                     fatal_data_addr,
    input logic [              5:0] bank0_read,
    input logic [              5:0] bank1_read
);

  localparam LINES = 1 << `CHX_DBL_W;
  localparam SLOTS = 1 << `CHX_RDF_W;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire write_cmd = dbw_valid && !fence;
  wire merge_cmd = write_cmd && (|dbw_merge);
  wire [`CHX_DBL_W:0] write_slot = {dbw_line, dbw_beat};
  wire [`CHX_DBL_W:0] read_slot = {wrd_line, wrd_beat};

  // A unit test drives an R2 collision on purpose and turns this one assertion off.
  bit allow_r2_collision;
  initial allow_r2_collision = $test$plusargs("dbuf_allow_r2_collision");

  // cycles since the last write command to each line beat, saturating at the gap
  int unsigned age[2*LINES];
  // writes since the last plain write of each line beat, and the generation of that write
  int unsigned writes[2*LINES];
  logic [1:0] use_gen[2*LINES];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2 * LINES; slot++) begin
      if (!rst_n) begin
        age[slot] <= `CHX_DB_GAP;
        writes[slot] <= 0;
        use_gen[slot] <= 2'b00;
      end else if (write_cmd && int'(write_slot) == slot) begin
        age[slot] <= 1;
        use_gen[slot] <= dbw_gen;
        writes[slot] <= merge_cmd ? writes[slot] + 1 : 1;
      end else begin
        if (age[slot] < `CHX_DB_GAP) age[slot] <= age[slot] + 1;
        if (wrd_valid && int'(read_slot) == slot) writes[slot] <= 0;
      end
    end
  end

  // verilog_format: off

  // R1: a W read comes at least the gap after the last write command to its beat. Merges are
  // exempt, because the buffer forwards the words of its last two writes to them.
  a_r1_w_gap: assert property (wrd_valid |-> age[read_slot] >= `CHX_DB_GAP);

  // R2: one read port
  a_r2_one_read: assert property (disable iff (!rst_n || allow_r2_collision)
      merge_cmd |-> !wrd_valid);

  // R3: the first write of a use never merges, and a use has at most two writes. Allocations
  // do not reach the buffer, and a line allocated four times without a write comes back to the
  // same generation, so a plain write may always start a new use. We therefore count from the
  // last plain write: a merge must follow a plain write of its generation since the last W
  // read, with no other merge in between.
  a_r3_first_plain: assert property (
      merge_cmd |-> writes[write_slot] != 0 && use_gen[write_slot] == dbw_gen);
  a_r3_two_writes: assert property (merge_cmd |-> writes[write_slot] < 2);

  // verilog_format: on

  // R4: a slot is read by its CompData command before the next R beat goes into it. The
  // checker keeps its own push pointer with the lap count.
  logic [`CHX_RDF_W-1:0] push_slot;
  logic [1:0] push_lap;
  logic [SLOTS-1:0] full;
  logic [1:0] full_lap[SLOTS];
  wire push = r_push && !fence;
  wire [`CHX_RDF_W-1:0] read_slot_index = md_slot[`CHX_RDF_W-1:0];
  wire [1:0] read_lap = md_slot[`CHX_RDF_W+:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_slot <= '0;
      push_lap <= 2'b00;
      full <= '0;
    end else begin
      if (push) begin
        push_slot <= push_slot + 1'b1;
        if (&push_slot) push_lap <= {push_lap[0], ~push_lap[1]};
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push && int'(push_slot) == slot) begin
          full[slot] <= 1'b1;
          full_lap[slot] <= push_lap;
        end else if (md_valid && int'(read_slot_index) == slot) begin
          full[slot] <= 1'b0;
        end
      end
    end
  end

  // verilog_format: off

  a_r4_push_free: assert property (
      push |-> !full[push_slot] || (md_valid && read_slot_index == push_slot));
  a_r4_read_full: assert property (
      md_valid |-> full[read_slot_index] && full_lap[read_slot_index] == read_lap);

  // no command meets the reset sweep
  a_sweep_quiet: assert property (sweep |-> !dbw_valid && !wrd_valid && !md_valid && !r_push);

  // the two write row registers agree, or the fault is fatal
  a_row_pair: assert property (wr_line_reg != wr_line_copy_reg |=> fatal_data_addr);
  a_ptr_pair: assert property (fifo_push_ptr_reg != fifo_push_ptr_copy_reg |-> fatal_data_addr);

  // A beat is one row across the six macros of its bank, so the six are read together, and a
  // W or merge read reaches its bank in the next cycle.
  a_bank_columns: assert property (
      (&bank0_read || !(|bank0_read)) && (&bank1_read || !(|bank1_read)));
  a_read_bank: assert property (
      wrd_valid && !merge_cmd |=> ($past(wrd_beat) ? &bank1_read : &bank0_read));
  a_merge_bank: assert property (
      merge_cmd |=> ($past(dbw_beat) ? &bank1_read : &bank0_read));

  // fixed latencies
  a_write_latency: assert property (write_cmd |-> ##WR_LAT wr_valid_reg);
  a_wq_latency: assert property (wrd_valid |-> ##WRD_LAT wq_valid);
  a_wq_only: assert property (wq_valid |-> $past(wrd_valid, WRD_LAT));

  // verilog_format: on

endmodule

bind chx_data_buf chx_data_buf_sva #(
    .WR_LAT (CHX_DB_WR_LAT),
    .WRD_LAT(CHX_WRD_LAT)
) u_data_buf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fence(fence),
    .sweep(sweeping),
    .dbw_valid(dbw_valid),
    .dbw_line(dbw_line),
    .dbw_beat(dbw_beat),
    .dbw_gen(dbw_gen),
    .dbw_merge(dbw_merge),
    .wrd_valid(wrd_valid),
    .wrd_line(wrd_line),
    .wrd_beat(wrd_beat),
    .wq_valid(wq_valid),
    .wr_valid_reg(wr_valid_reg),
    .wr_line_reg(wr_line_reg),
    .wr_line_copy_reg(wr_line_copy_reg),
    .r_push(r_push),
    .md_valid(md_valid),
    .md_slot(md_slot),
    .fifo_push_ptr_reg(fifo_push_ptr_reg),
    .fifo_push_ptr_copy_reg(fifo_push_ptr_copy_reg),
    .fatal_data_addr(fatal_data_addr),
    .bank0_read({
      u_bank0_w5.u_macro.ren_in,
      u_bank0_w4.u_macro.ren_in,
      u_bank0_w3.u_macro.ren_in,
      u_bank0_w2.u_macro.ren_in,
      u_bank0_w1.u_macro.ren_in,
      u_bank0_w0.u_macro.ren_in
    }),
    .bank1_read({
      u_bank1_w5.u_macro.ren_in,
      u_bank1_w4.u_macro.ren_in,
      u_bank1_w3.u_macro.ren_in,
      u_bank1_w2.u_macro.ren_in,
      u_bank1_w1.u_macro.ren_in,
      u_bank1_w0.u_macro.ren_in
    })
);

// Line-data error events: picks the word to log from each source and serializes the sources
// onto the single event port. A source event waits in its own register while another source
// is logged, and a second event from that source while it waits is dropped.

`include "chx_defines.vh"

module chx_data_events (
    input wire clk,
    input wire rst_n,

    // W port decoders (port 0)
    input wire                                 wp_valid,
    input wire [            `CHX_DB_WORDS-1:0] wp_ce,
    input wire [            `CHX_DB_WORDS-1:0] wp_ue,
    input wire [            `CHX_DB_WORDS-1:0] wp_mismatch,
    input wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] wp_syndrome,
    input wire [              `CHX_LINE_W-1:0] wp_addr,
    input wire                                 wp_beat,

    // m_dat decoders (port 1)
    input wire                                 md_valid,
    input wire [            `CHX_DB_WORDS-1:0] md_ce,
    input wire [            `CHX_DB_WORDS-1:0] md_ue,
    input wire [            `CHX_DB_WORDS-1:0] md_mismatch,
    input wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] md_syndrome,
    input wire [              `CHX_LINE_W-1:0] md_addr,
    input wire                                 md_beat,

    // buffer read decoders, merge (port 2) or array test (port 3)
    input wire                                 bf_valid,
    input wire                                 bf_test,
    input wire [            `CHX_DB_WORDS-1:0] bf_ce,
    input wire [            `CHX_DB_WORDS-1:0] bf_ue,
    input wire [            `CHX_DB_WORDS-1:0] bf_mismatch,
    input wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] bf_syndrome,
    input wire [              `CHX_LINE_W-1:0] bf_addr,
    input wire                                 bf_beat,

    output wire                   ev_dce_valid,
    output wire                   ev_due_valid,
    output wire                   ev_d_mismatch,
    output wire [            1:0] ev_d_port,
    output wire [`CHX_LINE_W-1:0] ev_d_addr,
    output wire                   ev_d_beat,
    output wire [            1:0] ev_d_word,
    output wire [            7:0] ev_d_syndrome
);

  localparam SOURCES = 3;
  localparam RECORD_W = 1 + 1 + 2 + `CHX_LINE_W + 1 + 2 + `CHX_DCHK_W;

  // record fields
  localparam REC_SYN_LO = 0;
  localparam REC_WORD_LO = REC_SYN_LO + `CHX_DCHK_W;
  localparam REC_BEAT = REC_WORD_LO + 2;
  localparam REC_ADDR_LO = REC_BEAT + 1;
  localparam REC_PORT_LO = REC_ADDR_LO + `CHX_LINE_W;
  localparam REC_MISMATCH = REC_PORT_LO + 2;
  localparam REC_DUE = REC_MISMATCH + 1;

  wire [ SOURCES-1:0] found;
  wire [RECORD_W-1:0] record[0:SOURCES-1];

  chx_data_events_pick u_pick_w (
      .valid   (wp_valid),
      .ce      (wp_ce),
      .ue      (wp_ue),
      .mismatch(wp_mismatch),
      .syndrome(wp_syndrome),
      .port    (2'd0),
      .addr    (wp_addr),
      .beat    (wp_beat),
      .found   (found[0]),
      .record  (record[0])
  );

  chx_data_events_pick u_pick_buf (
      .valid   (bf_valid),
      .ce      (bf_ce),
      .ue      (bf_ue),
      .mismatch(bf_mismatch),
      .syndrome(bf_syndrome),
      .port    (bf_test ? 2'd3 : 2'd2),
      .addr    (bf_test ? {`CHX_LINE_W{1'b0}} : bf_addr),
      .beat    (bf_beat),
      .found   (found[1]),
      .record  (record[1])
  );

  chx_data_events_pick u_pick_md (
      .valid   (md_valid),
      .ce      (md_ce),
      .ue      (md_ue),
      .mismatch(md_mismatch),
      .syndrome(md_syndrome),
      .port    (2'd1),
      .addr    (md_addr),
      .beat    (md_beat),
      .found   (found[2]),
      .record  (record[2])
  );

  // waiting events, lowest source first
  reg  [ SOURCES-1:0] held_reg;
  reg  [RECORD_W-1:0] held_record_reg[0:SOURCES-1];
  wire [ SOURCES-1:0] taken;

  assign taken[0] = held_reg[0];
  assign taken[1] = held_reg[1] & ~held_reg[0];
  assign taken[2] = held_reg[2] & ~held_reg[1] & ~held_reg[0];

  integer s;
  always @(posedge clk) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (!rst_n) begin
        held_reg[s] <= 1'b0;
      end else if (found[s] && (!held_reg[s] || taken[s])) begin
        held_reg[s] <= 1'b1;
      end else if (taken[s]) begin
        held_reg[s] <= 1'b0;
      end
      if (found[s] && (!held_reg[s] || taken[s])) begin
        held_record_reg[s] <= record[s];
      end
    end
  end

  wire [RECORD_W-1:0] out_record = taken[0] ? held_record_reg[0] :
                                   taken[1] ? held_record_reg[1] : held_record_reg[2];
  wire out_valid = |held_reg;

  assign ev_dce_valid = out_valid & ~out_record[REC_DUE];
  assign ev_due_valid = out_valid & out_record[REC_DUE];
  assign ev_d_mismatch = out_record[REC_MISMATCH];
  assign ev_d_port = out_record[REC_PORT_LO+:2];
  assign ev_d_addr = out_record[REC_ADDR_LO+:`CHX_LINE_W];
  assign ev_d_beat = out_record[REC_BEAT];
  assign ev_d_word = out_record[REC_WORD_LO+:2];
  assign ev_d_syndrome = out_record[REC_SYN_LO+:`CHX_DCHK_W];

endmodule

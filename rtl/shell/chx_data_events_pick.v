// One event record per decoded beat: the lowest failing word, mismatches first, then
// uncorrectable words, then corrected ones

`include "chx_defines.vh"

module chx_data_events_pick (
    input  wire                                 valid,
    input  wire [            `CHX_DB_WORDS-1:0] ce,
    input  wire [            `CHX_DB_WORDS-1:0] ue,
    input  wire [            `CHX_DB_WORDS-1:0] mismatch,
    input  wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] syndrome,
    input  wire [                          1:0] port,
    input  wire [              `CHX_LINE_W-1:0] addr,
    input  wire                                 beat,
    output wire                                 found,
    output wire [  `CHX_LINE_W+`CHX_DCHK_W+6:0] record
);

  wire [`CHX_DB_WORDS-1:0] candidates = (|mismatch) ? mismatch : (|ue) ? ue : ce;

  reg [1:0] word;
  always @(*) begin
    casez (candidates)
      4'b???1: word = 2'd0;
      4'b??10: word = 2'd1;
      4'b?100: word = 2'd2;
      default: word = 2'd3;
    endcase
  end

  assign found = valid & (|candidates);
  assign record = {
    |(ue | mismatch), |mismatch, port, addr, beat, word, syndrome[word*`CHX_DCHK_W+:`CHX_DCHK_W]
  };

endmodule

// Codec of the read-data FIFO: the encoder of an R beat at its push and the decoders of a slot
// read by a CompData command, each against the slot and lap of the FIFO place

`include "chx_defines.vh"

module chx_data_fifo_code (
    input  wire [              `CHX_DATA_W-1:0] push_data,
    input  wire [               `CHX_RDF_W+1:0] push_place,
    output wire [             `CHX_DCODE_W-1:0] push_code,
    input  wire [             `CHX_DCODE_W-1:0] read_code,
    input  wire [               `CHX_RDF_W+1:0] read_place,
    output wire [              `CHX_DATA_W-1:0] read_data,
    output wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] read_syndrome,
    output wire [            `CHX_DB_WORDS-1:0] read_ce,
    output wire [            `CHX_DB_WORDS-1:0] read_ue,
    output wire [            `CHX_DB_WORDS-1:0] read_mismatch
);

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;
  localparam CHECKS_W = WORDS * `CHX_DCHK_W;
  localparam PLACE_W = `CHX_DBL_W + 3;

  // A slot takes the place of a line with beat 0, and its lap that of the generation.
  function [PLACE_W-1:0] slot_place;
    input [`CHX_RDF_W+1:0] place;
    begin
      slot_place = {
        place[`CHX_RDF_W+:2], 1'b0, {`CHX_DBL_W - `CHX_RDF_W{1'b0}}, place[`CHX_RDF_W-1:0]
      };
    end
  endfunction

  // Push encoder
  wire [CHECKS_W-1:0] push_fold;

  chx_data_fold u_push_fold (
      .place(slot_place(push_place)),
      .check(push_fold)
  );

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_push_enc
      wire [`CHX_DCHK_W-1:0] data_check;

      chx_ecc72_enc u_enc (
          .data (push_data[w*WORD_W+:WORD_W]),
          .check(data_check)
      );

      assign push_code[w*CODE_WORD_W+:CODE_WORD_W] = {
        data_check ^ push_fold[w*`CHX_DCHK_W+:`CHX_DCHK_W], push_data[w*WORD_W+:WORD_W]
      };
    end
  endgenerate

  // CompData read decoders
  chx_data_check u_read_check (
      .code    (read_code),
      .place   (slot_place(read_place)),
      .data    (read_data),
      .syndrome(read_syndrome),
      .ce      (read_ce),
      .ue      (read_ue),
      .mismatch(read_mismatch)
  );

endmodule

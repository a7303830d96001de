// Hsiao (72,64) decoder of one line-data word, with the line, beat, generation and word folded in.
// The syndrome is the stored check bits XOR the check bits of the data read and of the fold we
// expect. A data column flips that bit and a unit column is a check-bit error, both corrected. A
// folded column means the word belongs to another line, beat, use, word or slot (mismatch), and
// every other nonzero syndrome is uncorrectable.

`include "chx_defines.vh"
`include "chx_hsiao72.vh"

module chx_ecc72_dec (
    input  wire [`CHX_DWORD_W-1:0] data,
    input  wire [ `CHX_DCHK_W-1:0] check,
    input  wire [`CHX_DFOLD_W-1:0] fold,
    output wire [`CHX_DWORD_W-1:0] data_out,
    output wire [ `CHX_DCHK_W-1:0] syndrome,
    output wire                    ce,
    output wire                    ue,
    output wire                    mismatch
);

  localparam [`CHX_DWORD_W*`CHX_DCHK_W-1:0] COLUMNS = {
    `CHX_HSIAO72_COL63,
    `CHX_HSIAO72_COL62,
    `CHX_HSIAO72_COL61,
    `CHX_HSIAO72_COL60,
    `CHX_HSIAO72_COL59,
    `CHX_HSIAO72_COL58,
    `CHX_HSIAO72_COL57,
    `CHX_HSIAO72_COL56,
    `CHX_HSIAO72_COL55,
    `CHX_HSIAO72_COL54,
    `CHX_HSIAO72_COL53,
    `CHX_HSIAO72_COL52,
    `CHX_HSIAO72_COL51,
    `CHX_HSIAO72_COL50,
    `CHX_HSIAO72_COL49,
    `CHX_HSIAO72_COL48,
    `CHX_HSIAO72_COL47,
    `CHX_HSIAO72_COL46,
    `CHX_HSIAO72_COL45,
    `CHX_HSIAO72_COL44,
    `CHX_HSIAO72_COL43,
    `CHX_HSIAO72_COL42,
    `CHX_HSIAO72_COL41,
    `CHX_HSIAO72_COL40,
    `CHX_HSIAO72_COL39,
    `CHX_HSIAO72_COL38,
    `CHX_HSIAO72_COL37,
    `CHX_HSIAO72_COL36,
    `CHX_HSIAO72_COL35,
    `CHX_HSIAO72_COL34,
    `CHX_HSIAO72_COL33,
    `CHX_HSIAO72_COL32,
    `CHX_HSIAO72_COL31,
    `CHX_HSIAO72_COL30,
    `CHX_HSIAO72_COL29,
    `CHX_HSIAO72_COL28,
    `CHX_HSIAO72_COL27,
    `CHX_HSIAO72_COL26,
    `CHX_HSIAO72_COL25,
    `CHX_HSIAO72_COL24,
    `CHX_HSIAO72_COL23,
    `CHX_HSIAO72_COL22,
    `CHX_HSIAO72_COL21,
    `CHX_HSIAO72_COL20,
    `CHX_HSIAO72_COL19,
    `CHX_HSIAO72_COL18,
    `CHX_HSIAO72_COL17,
    `CHX_HSIAO72_COL16,
    `CHX_HSIAO72_COL15,
    `CHX_HSIAO72_COL14,
    `CHX_HSIAO72_COL13,
    `CHX_HSIAO72_COL12,
    `CHX_HSIAO72_COL11,
    `CHX_HSIAO72_COL10,
    `CHX_HSIAO72_COL9,
    `CHX_HSIAO72_COL8,
    `CHX_HSIAO72_COL7,
    `CHX_HSIAO72_COL6,
    `CHX_HSIAO72_COL5,
    `CHX_HSIAO72_COL4,
    `CHX_HSIAO72_COL3,
    `CHX_HSIAO72_COL2,
    `CHX_HSIAO72_COL1,
    `CHX_HSIAO72_COL0
  };

  localparam [`CHX_DFOLD_W*`CHX_DCHK_W-1:0] FOLD_COLUMNS = {
    `CHX_HSIAO72_FCOL11,
    `CHX_HSIAO72_FCOL10,
    `CHX_HSIAO72_FCOL9,
    `CHX_HSIAO72_FCOL8,
    `CHX_HSIAO72_FCOL7,
    `CHX_HSIAO72_FCOL6,
    `CHX_HSIAO72_FCOL5,
    `CHX_HSIAO72_FCOL4,
    `CHX_HSIAO72_FCOL3,
    `CHX_HSIAO72_FCOL2,
    `CHX_HSIAO72_FCOL1,
    `CHX_HSIAO72_FCOL0
  };

  wire [ `CHX_DCHK_W-1:0] data_check;
  wire [ `CHX_DCHK_W-1:0] fold_check;
  wire [`CHX_DWORD_W-1:0] flip;
  wire [`CHX_DFOLD_W-1:0] fold_hit;
  wire                    check_bit_error;

  // syndrome trees
  chx_ecc72_enc u_data_check (
      .data (data),
      .check(data_check)
  );

  chx_ecc72_fold u_fold_check (
      .fold (fold),
      .check(fold_check)
  );

  // A data row is five levels deep and a fold row four, so we add the stored check bit to the
  // fold sum first and the row stays at six levels. This is the regrouping of the reference thesis
  // on finite-field arithmetic architectures (chapter on the 192-bit polynomial multiplier):
  // terms over disjoint bits are combined where the tree has room, not appended at its root.
  assign syndrome = (check ^ fold_check) ^ data_check;

  // classification
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `CHX_DWORD_W; bit_index = bit_index + 1) begin : g_flip
      assign flip[bit_index] = (syndrome == COLUMNS[bit_index*`CHX_DCHK_W+:`CHX_DCHK_W]);
    end
    for (bit_index = 0; bit_index < `CHX_DFOLD_W; bit_index = bit_index + 1) begin : g_fold
      assign fold_hit[bit_index] = (syndrome == FOLD_COLUMNS[bit_index*`CHX_DCHK_W+:`CHX_DCHK_W]);
    end
  endgenerate

  assign check_bit_error = (syndrome != {`CHX_DCHK_W{1'b0}})
                         & ((syndrome & (syndrome - 1'b1)) == {`CHX_DCHK_W{1'b0}});

  assign data_out = data ^ flip;
  assign ce = (|flip) | check_bit_error;
  assign mismatch = |fold_hit;
  assign ue = (syndrome != {`CHX_DCHK_W{1'b0}}) & ~ce & ~mismatch;

endmodule

// Hsiao (42,35) syndrome decoder with single-error correction.
//
// The syndrome is the stored check bits XOR the check bits recomputed from the stored data. A
// syndrome equal to a data column flips that bit, a weight-one syndrome is a check-bit error and
// leaves the data alone, and every other nonzero syndrome (all double errors among them, since
// they have even weight) is flagged uncorrectable.

`include "chx_defines.vh"
`include "chx_hsiao.vh"

module chx_ecc_dec (
    input  wire [ `CHX_CW_W-1:0] codeword,
    output wire [`CHX_DIR_W-1:0] data,
    output wire [`CHX_ECC_W-1:0] syndrome,
    output wire                  corrected,
    output wire                  uncorrectable
);

  localparam [`CHX_DIR_W*`CHX_ECC_W-1:0] COLUMNS = {
    `CHX_HSIAO_COL34,
    `CHX_HSIAO_COL33,
    `CHX_HSIAO_COL32,
    `CHX_HSIAO_COL31,
    `CHX_HSIAO_COL30,
    `CHX_HSIAO_COL29,
    `CHX_HSIAO_COL28,
    `CHX_HSIAO_COL27,
    `CHX_HSIAO_COL26,
    `CHX_HSIAO_COL25,
    `CHX_HSIAO_COL24,
    `CHX_HSIAO_COL23,
    `CHX_HSIAO_COL22,
    `CHX_HSIAO_COL21,
    `CHX_HSIAO_COL20,
    `CHX_HSIAO_COL19,
    `CHX_HSIAO_COL18,
    `CHX_HSIAO_COL17,
    `CHX_HSIAO_COL16,
    `CHX_HSIAO_COL15,
    `CHX_HSIAO_COL14,
    `CHX_HSIAO_COL13,
    `CHX_HSIAO_COL12,
    `CHX_HSIAO_COL11,
    `CHX_HSIAO_COL10,
    `CHX_HSIAO_COL9,
    `CHX_HSIAO_COL8,
    `CHX_HSIAO_COL7,
    `CHX_HSIAO_COL6,
    `CHX_HSIAO_COL5,
    `CHX_HSIAO_COL4,
    `CHX_HSIAO_COL3,
    `CHX_HSIAO_COL2,
    `CHX_HSIAO_COL1,
    `CHX_HSIAO_COL0
  };

  wire [`CHX_ECC_W-1:0] recomputed;
  wire [`CHX_DIR_W-1:0] flip;
  wire                  check_bit_error;

  chx_ecc_enc u_enc (
      .data (codeword[`CHX_CW_DATA]),
      .check(recomputed)
  );

  assign syndrome = codeword[`CHX_CW_CHECK] ^ recomputed;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < `CHX_DIR_W; bit_index = bit_index + 1) begin : g_flip
      assign flip[bit_index] = (syndrome == COLUMNS[bit_index*`CHX_ECC_W+:`CHX_ECC_W]);
    end
  endgenerate

  assign check_bit_error = (syndrome != {`CHX_ECC_W{1'b0}})
                         & ((syndrome & (syndrome - 1'b1)) == {`CHX_ECC_W{1'b0}});

  assign data = codeword[`CHX_CW_DATA] ^ flip;
  assign corrected = (|flip) | check_bit_error;
  assign uncorrectable = (syndrome != {`CHX_ECC_W{1'b0}}) & ~corrected;

endmodule

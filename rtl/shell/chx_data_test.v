// Array test sequencer of the spare line. It waits for a free slot in the write stage, writes
// the pattern with the chosen code bits flipped, then waits for a free read cycle and reads
// the beat back through the buffer's decoders.

`include "chx_defines.vh"

module chx_data_test (
    input wire clk,
    input wire rst_n,

    input  wire       test_start,
    input  wire       test_double,
    input  wire [8:0] test_bit0,
    input  wire [8:0] test_bit1,
    input  wire       test_beat,
    output wire       test_busy,
    output reg        test_done,

    // pipeline slots
    output wire                    write_req,
    input  wire                    write_grant,
    output wire                    read_req,
    input  wire                    read_grant,
    input  wire                    read_back,
    output wire                    beat,
    output wire [`CHX_DCODE_W-1:0] flip
);

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] WRITE = 2'd1;
  localparam [1:0] READ = 2'd2;
  localparam [1:0] CHECK = 2'd3;

  reg [1:0] state_reg;
  reg       double_reg;
  reg [8:0] bit0_reg;
  reg [8:0] bit1_reg;
  reg       beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IDLE;
      test_done <= 1'b0;
    end else begin
      test_done <= 1'b0;
      case (state_reg)
        IDLE:  if (test_start) state_reg <= WRITE;
        WRITE: if (write_grant) state_reg <= READ;
        READ:  if (read_grant) state_reg <= CHECK;
        default:
        if (read_back) begin
          state_reg <= IDLE;
          test_done <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == IDLE && test_start) begin
      double_reg <= test_double;
      bit0_reg   <= test_bit0;
      bit1_reg   <= test_bit1;
      beat_reg   <= test_beat;
    end
  end

  assign test_busy = state_reg != IDLE;
  assign write_req = state_reg == WRITE;
  assign read_req = state_reg == READ;
  assign beat = beat_reg;

  // flipped code bits
  genvar k;
  generate
    for (k = 0; k < `CHX_DCODE_W; k = k + 1) begin : g_flip
      assign flip[k] = (bit0_reg == k) | (double_reg & (bit1_reg == k));
    end
  endgenerate

endmodule

// Line-data error events from the W port decoders, the buffer's read decoders (merge or array
// test) and the m_dat decoders, one source per cycle on the single event port. Each source
// reports the lowest corrected and the lowest uncorrectable word of its beat with the number of
// words of each kind. A source waits in its own register while a higher one is reported, and
// a further beat from it in that time only adds to its word counts.

`include "chx_defines.vh"

module chx_data_events (
    input wire clk,
    input wire rst_n,

    // sources: 0 W port, 1 buffer read, 2 m_dat
    input wire [                            2:0] src_valid,
    input wire [            3*`CHX_DB_WORDS-1:0] src_ce,
    input wire [            3*`CHX_DB_WORDS-1:0] src_ue,
    input wire [            3*`CHX_DB_WORDS-1:0] src_mismatch,
    input wire [3*`CHX_DB_WORDS*`CHX_DCHK_W-1:0] src_syndrome,
    input wire [                            5:0] src_port,
    input wire [              3*`CHX_LINE_W-1:0] src_addr,
    input wire [                            2:0] src_beat,

    output wire                   ev_dce_valid,
    output wire                   ev_due_valid,
    output wire                   ev_d_mismatch,
    output wire [            1:0] ev_d_port,
    output wire [`CHX_LINE_W-1:0] ev_d_addr,
    output wire                   ev_d_beat,
    output wire [            1:0] ev_d_word,
    output wire [`CHX_DCHK_W-1:0] ev_d_syndrome,
    output wire [            1:0] ev_dce_word,
    output wire [`CHX_DCHK_W-1:0] ev_dce_syndrome,
    output wire [            2:0] ev_dce_count,
    output wire [            2:0] ev_due_count
);

  localparam SOURCES = 3;
  localparam WORDS = `CHX_DB_WORDS;
  localparam SYN_W = `CHX_DCHK_W;

  function [1:0] lowest;
    input [WORDS-1:0] words;
    begin
      casez (words)
        4'b???1: lowest = 2'd0;
        4'b??10: lowest = 2'd1;
        4'b?100: lowest = 2'd2;
        default: lowest = 2'd3;
      endcase
    end
  endfunction

  function [SYN_W-1:0] word_syndrome;
    input [WORDS*SYN_W-1:0] syndromes;
    input [1:0] word;
    begin
      word_syndrome = syndromes[word*SYN_W+:SYN_W];
    end
  endfunction

  function [2:0] count;
    input [WORDS-1:0] words;
    begin
      count = {2'b00, words[0]} + {2'b00, words[1]} + {2'b00, words[2]} + {2'b00, words[3]};
    end
  endfunction

  function [2:0] add_sat;
    input [2:0] a;
    input [2:0] b;
    reg [3:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_sat = sum[3] ? 3'd7 : sum[2:0];
    end
  endfunction

  wire [SOURCES-1:0] held;
  wire [SOURCES-1:0] held_dce;
  wire [SOURCES-1:0] held_due;
  wire [SOURCES-1:0] held_mismatch;
  wire [1:0] held_dce_word[0:SOURCES-1];
  wire [1:0] held_due_word[0:SOURCES-1];
  wire [SYN_W-1:0] held_dce_syndrome[0:SOURCES-1];
  wire [SYN_W-1:0] held_due_syndrome[0:SOURCES-1];
  wire [2:0] held_dce_count[0:SOURCES-1];
  wire [2:0] held_due_count[0:SOURCES-1];
  wire [1:0] held_port[0:SOURCES-1];
  wire [`CHX_LINE_W-1:0] held_addr[0:SOURCES-1];
  wire held_beat[0:SOURCES-1];
  wire [SOURCES-1:0] taken;

  assign taken[0] = held[0];
  assign taken[1] = held[1] & ~held[0];
  assign taken[2] = held[2] & ~held[1] & ~held[0];

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      reg held_reg;
      reg dce_reg;
      reg due_reg;
      reg mismatch_reg;
      reg [1:0] dce_word_reg;
      reg [1:0] due_word_reg;
      reg [SYN_W-1:0] dce_syndrome_reg;
      reg [SYN_W-1:0] due_syndrome_reg;
      reg [2:0] dce_count_reg;
      reg [2:0] due_count_reg;
      reg [1:0] port_reg;
      reg [`CHX_LINE_W-1:0] addr_reg;
      reg beat_reg;

      wire [WORDS-1:0] ce = src_ce[s*WORDS+:WORDS];
      wire [WORDS-1:0] bad = src_ue[s*WORDS+:WORDS] | src_mismatch[s*WORDS+:WORDS];
      wire [WORDS-1:0] mismatch = src_mismatch[s*WORDS+:WORDS];
      wire [WORDS*SYN_W-1:0] syndromes = src_syndrome[s*WORDS*SYN_W+:WORDS*SYN_W];
      wire [1:0] dce_word = lowest(ce);
      wire [1:0] due_word = lowest(bad);
      wire found = src_valid[s] & (|(ce | bad));
      wire fresh = ~held_reg | taken[s];

      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= 1'b0;
        end else if (found) begin
          held_reg <= 1'b1;
        end else if (taken[s]) begin
          held_reg <= 1'b0;
        end

        if (found) begin
          if (fresh) begin
            port_reg <= src_port[s*2+:2];
            addr_reg <= src_addr[s*`CHX_LINE_W+:`CHX_LINE_W];
            beat_reg <= src_beat[s];
          end
          dce_reg <= (|ce) | (~fresh & dce_reg);
          due_reg <= (|bad) | (~fresh & due_reg);
          dce_count_reg <= fresh ? count(ce) : add_sat(dce_count_reg, count(ce));
          due_count_reg <= fresh ? count(bad) : add_sat(due_count_reg, count(bad));
          if ((|ce) && (fresh || !dce_reg)) begin
            dce_word_reg <= dce_word;
            dce_syndrome_reg <= word_syndrome(syndromes, dce_word);
          end
          if ((|bad) && (fresh || !due_reg)) begin
            due_word_reg <= due_word;
            due_syndrome_reg <= word_syndrome(syndromes, due_word);
            mismatch_reg <= mismatch[due_word];
          end
        end
      end

      assign held[s] = held_reg;
      assign held_dce[s] = dce_reg;
      assign held_due[s] = due_reg;
      assign held_mismatch[s] = mismatch_reg;
      assign held_dce_word[s] = dce_word_reg;
      assign held_due_word[s] = due_word_reg;
      assign held_dce_syndrome[s] = dce_syndrome_reg;
      assign held_due_syndrome[s] = due_syndrome_reg;
      assign held_dce_count[s] = dce_count_reg;
      assign held_due_count[s] = due_count_reg;
      assign held_port[s] = port_reg;
      assign held_addr[s] = addr_reg;
      assign held_beat[s] = beat_reg;
    end
  endgenerate

  wire [1:0] pick = taken[0] ? 2'd0 : taken[1] ? 2'd1 : 2'd2;
  wire out_valid = |held;

  assign ev_dce_valid = out_valid & held_dce[pick];
  assign ev_due_valid = out_valid & held_due[pick];
  assign ev_d_mismatch = held_mismatch[pick];
  assign ev_d_port = held_port[pick];
  assign ev_d_addr = held_addr[pick];
  assign ev_d_beat = held_beat[pick];
  assign ev_d_word = held_due[pick] ? held_due_word[pick] : held_dce_word[pick];
  assign ev_d_syndrome = held_due[pick] ? held_due_syndrome[pick] : held_dce_syndrome[pick];
  assign ev_dce_word = held_dce_word[pick];
  assign ev_dce_syndrome = held_dce_syndrome[pick];
  assign ev_dce_count = held_dce[pick] ? held_dce_count[pick] : 3'd0;
  assign ev_due_count = held_due[pick] ? held_due_count[pick] : 3'd0;

endmodule

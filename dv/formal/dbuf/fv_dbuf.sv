// Line-data buffer proof harness: free commands under the core rules, one tracked line beat
// whose writes and reads are timed at the macro ports, and a reference count of FIFO pushes

`include "chx_defines.vh"

module fv_dbuf (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     fence,
    input wire                     dbw_valid,
    input wire [   `CHX_DBL_W-1:0] dbw_line,
    input wire                     dbw_beat,
    input wire [`CHX_DB_WORDS-1:0] dbw_merge,
    input wire                     wrd_valid,
    input wire [   `CHX_DBL_W-1:0] wrd_line,
    input wire                     wrd_beat,
    input wire                     r_push,
    input wire                     md_valid,
    input wire                     test_start,
    input wire [   `CHX_DBL_W-1:0] track_line,
    input wire                     track_beat
);

  localparam PTR_W = `CHX_RDF_W + 2;
  localparam [`CHX_DBL_W-1:0] SPARE = `CHX_NUM_TRK + `CHX_WBQ_DEPTH;

  chx_data_buf u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fence          (fence),
      .s_dat_valid    (1'b0),
      .s_dat_data     ({`CHX_DATA_W{1'b0}}),
      .dbw_valid      (dbw_valid),
      .dbw_line       (dbw_line),
      .dbw_beat       (dbw_beat),
      .dbw_gen        (2'b00),
      .dbw_take       ({`CHX_BE_W{1'b1}}),
      .dbw_merge      (dbw_merge),
      .dbw_addr       ({`CHX_LINE_W{1'b0}}),
      .wrd_valid      (wrd_valid),
      .wrd_line       (wrd_line),
      .wrd_beat       (wrd_beat),
      .wrd_gen        (2'b00),
      .wrd_strb       ({`CHX_BE_W{1'b1}}),
      .wrd_last       (wrd_beat),
      .wrd_addr       ({`CHX_LINE_W{1'b0}}),
      .wq_valid       (),
      .wq_code        (),
      .wq_fold        (),
      .wq_strb        (),
      .wq_row_mismatch(),
      .wq_last        (),
      .wq_addr        (),
      .wp_valid       (1'b0),
      .wp_ce          ({`CHX_DB_WORDS{1'b0}}),
      .wp_ue          ({`CHX_DB_WORDS{1'b0}}),
      .wp_mismatch    ({`CHX_DB_WORDS{1'b0}}),
      .wp_syndrome    ({(`CHX_DB_WORDS * `CHX_DCHK_W) {1'b0}}),
      .wp_addr        ({`CHX_LINE_W{1'b0}}),
      .wp_beat        (1'b0),
      .r_push         (r_push),
      .r_data         ({`CHX_DATA_W{1'b0}}),
      .md_valid       (md_valid),
      .md_slot        ({PTR_W{1'b0}}),
      .md_beat        (1'b0),
      .md_addr        ({`CHX_LINE_W{1'b0}}),
      .md_data        (),
      .md_ce          (),
      .md_ue          (),
      .md_mismatch    (),
      .test_start     (test_start),
      .test_double    (1'b0),
      .test_bit0      (9'd0),
      .test_bit1      (9'd0),
      .test_beat      (1'b0),
      .test_busy      (),
      .test_done      (),
      .ev_dce_valid   (),
      .ev_due_valid   (),
      .ev_d_mismatch  (),
      .ev_d_port      (),
      .ev_d_addr      (),
      .ev_d_beat      (),
      .ev_d_word      (),
      .ev_d_syndrome  (),
      .ev_dce_word    (),
      .ev_dce_syndrome(),
      .ev_dce_count   (),
      .ev_due_count   (),
      .fatal_data_ue  (),
      .fatal_data_addr()
  );

  // Tracked beat: write commands of the last three cycles, and the W command of the last one
  wire track_cmd = rst_n && dbw_valid && !fence && dbw_line == track_line && dbw_beat == track_beat;
  wire track_w = rst_n && wrd_valid && wrd_line == track_line && wrd_beat == track_beat;
  wire merge_cmd = dbw_valid && !fence && (|dbw_merge);
  reg [2:0] cmd_history_reg;
  reg w_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_history_reg <= 3'b000;
      w_last_reg      <= 1'b0;
    end else begin
      cmd_history_reg <= {cmd_history_reg[1:0], track_cmd};
      w_last_reg      <= track_w;
    end
  end

  wire track_write = u_dut.bank_wr_en[track_beat] && u_dut.wr_row == track_line && !u_dut.sweeping;
  wire track_read = u_dut.bank_rd_en[track_beat] && u_dut.rd_line == track_line;

  // A write lands exactly three cycles after its command, and only then.
  wire write_lands = !cmd_history_reg[2] || track_write;
  wire write_from_cmd = !track_write || cmd_history_reg[2];

  // A W read samples its row one cycle after its command, when no write of the beat is still
  // on its way or landing at the same edge.
  wire read_samples = !w_last_reg || track_read;
  wire read_after_landing = !(w_last_reg && track_read) || (cmd_history_reg == 3'b000 &&
      !track_write);

  // Reference push pointer {lap, slot}, the lap in Gray order
  reg [PTR_W-1:0] push_ref_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ref_reg <= {PTR_W{1'b0}};
    end else if (r_push && !fence) begin
      push_ref_reg[`CHX_RDF_W-1:0] <= push_ref_reg[`CHX_RDF_W-1:0] + 1'b1;
      if (&push_ref_reg[`CHX_RDF_W-1:0]) begin
        push_ref_reg[PTR_W-1:`CHX_RDF_W] <= {push_ref_reg[`CHX_RDF_W], ~push_ref_reg[PTR_W-1]};
      end
    end
  end

  wire pointer_held = u_dut.fifo_push_ptr_reg == push_ref_reg &&
      u_dut.fifo_push_ptr_copy_reg == push_ref_reg;

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  // reset first, the core rules R1 for the tracked beat and R2, and no command in the sweep
  always @(*) begin
    if (!started_reg) assume (!rst_n);
    assume (track_line != SPARE);
    assume (!(track_w && (track_cmd || cmd_history_reg[0] || cmd_history_reg[1])));
    assume (!(merge_cmd && wrd_valid));
    assume (!(u_dut.sweeping && (dbw_valid || wrd_valid || md_valid || r_push)));
  end

  always @(posedge clk) begin
    if (started_reg) assume (track_line == $past(track_line) && track_beat == $past(track_beat));
  end

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      a_write_lands : assert (write_lands);
      a_write_from_cmd : assert (write_from_cmd);
      a_read_samples : assert (read_samples);
      a_read_after_landing : assert (read_after_landing);
      a_pointer_held : assert (pointer_held);
    end
  end
`endif

endmodule

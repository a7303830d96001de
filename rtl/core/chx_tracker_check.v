// Inbound flit judging of the tracker: header registers and protocol error reports.
//
// The tracker matches each s_rsp flit and s_dat beat one cycle after the port, against the
// entries and the read queue. We keep the header fields that the matching needs for that cycle
// and turn what the entries and the read queue did with each flit into at most one report per
// cycle, with the first reason that applies to the first offending flit.

`include "chx_defines.vh"

module chx_tracker_check #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter RDQ_DEPTH = `CHX_RDQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // flits at the port
    input wire [             1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire                    s_dat_valid,
    input wire [ `CHX_DATH_W-1:0] s_dat_flit,

    // headers in the judging cycle
    output reg  [2*`CHX_AGENT_W-1:0] rsp_agent,
    output wire                      beat_valid,
    output reg  [  `CHX_AGENT_W-1:0] beat_agent,
    output reg  [ `CHX_DAT_OP_W-1:0] beat_op,
    output reg  [         TRK_W-1:0] beat_slot,
    output reg                       beat_index,
    output reg                       beat_err,
    output reg                       beat_be_bad,
    output reg                       beat_state_bad,
    output wire                      beat_bad,

    // what the entries and the read queue made of them
    input wire [             1:0] ev_rsp_valid,
    input wire [2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire [             1:0] rsp_taken,
    input wire [             1:0] rsp_misfit,
    input wire [             1:0] rsp_state_bad,
    input wire                    dat_taken,
    input wire                    dat_repeat,
    input wire                    dat_op_bad,
    input wire                    dat_state_bad,

    // reports
    output reg                     ev_proto_err_valid,
    output reg                     ev_proto_err_more,
    output reg [ `CHX_AGENT_W-1:0] ev_proto_err_agent,
    output reg [ `CHX_PCHAN_W-1:0] ev_proto_err_chan,
    output reg [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode,
    output reg [  `CHX_PERR_W-1:0] ev_proto_err_reason
);

  localparam OP_W = `CHX_DAT_OP_W;
  localparam integer HID_COUNT = NUM_TRK + RDQ_DEPTH;
  localparam [`CHX_TXNID_W:0] TXNID_LIMIT = HID_COUNT[`CHX_TXNID_W:0];

  integer i;

  reg [1:0] rsp_in_valid_reg;
  reg [1:0] rsp_in_miss_reg;
  reg [2*`CHX_RSP_OP_W-1:0] rsp_in_op_reg;
  reg dat_in_valid_reg;
  reg dat_in_miss_reg;

  // Only the header fields of the inbound flits are read here.
  // verilator lint_off UNUSEDSIGNAL
  wire [`CHX_DATH_W-1:0] dat_in = s_dat_flit;
  wire [2*`CHX_RSP_W-1:0] rsp_in = s_rsp_flit;
  // verilator lint_on UNUSEDSIGNAL
  wire [`CHX_TXNID_W-1:0] dat_in_txnid = dat_in[`CHX_DAT_TXNID];
  wire [OP_W-1:0] dat_in_op = dat_in[`CHX_DAT_OPCODE];
  wire dat_in_full = dat_in_op == `CHX_DAT_SNP_RESP_DATA || dat_in_op == `CHX_DAT_CB_WR_DATA;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_in_valid_reg <= 2'b00;
      dat_in_valid_reg <= 1'b0;
    end else begin
      rsp_in_valid_reg <= s_rsp_valid;
      dat_in_valid_reg <= s_dat_valid;
    end
  end

  // A data beat can only belong to a tracker, so a TxnID of the read queue misses like one
  // beyond it.
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rsp_in
      // verilator lint_off UNUSEDSIGNAL
      wire [  `CHX_RSP_W-1:0] flit = rsp_in[lane*`CHX_RSP_W+:`CHX_RSP_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_RSP_TXNID];

      always @(posedge clk) begin
        rsp_in_miss_reg[lane] <= {1'b0, txnid} >= TXNID_LIMIT;
        rsp_agent[lane*`CHX_AGENT_W+:`CHX_AGENT_W] <= flit[`CHX_RSP_AGENT];
        rsp_in_op_reg[lane*`CHX_RSP_OP_W+:`CHX_RSP_OP_W] <= flit[`CHX_RSP_OPCODE];
      end
    end
  endgenerate

  always @(posedge clk) begin
    dat_in_miss_reg <= dat_in_txnid[`CHX_TXNID_W-1:TRK_W] != {(`CHX_TXNID_W - TRK_W) {1'b0}};
    beat_agent      <= dat_in[`CHX_DAT_AGENT];
    beat_op         <= dat_in_op;
    beat_slot       <= dat_in_txnid[TRK_W-1:0];
    beat_index      <= dat_in[`CHX_DAT_BEAT];
    beat_err        <= dat_in[`CHX_DAT_ERR] != `CHX_ERR_OK;
    beat_be_bad     <= dat_in_full && !(&dat_in[`CHX_DAT_BE]);
    beat_state_bad  <= dat_in[`CHX_DAT_STATE] != `CHX_ST_I;
  end

  assign beat_valid = dat_in_valid_reg && !dat_in_miss_reg;

  // a matched beat with any of the reasons below
  assign beat_bad   = beat_err || beat_be_bad || dat_repeat || dat_op_bad || dat_state_bad;

  // Every offending flit is reported once, with the first reason that applies. A transfer is
  // judged beat by beat, so a pair with one bad beat gives one report.
  reg [2:0] perr_hit;
  reg [3*`CHX_PERR_W-1:0] perr_reason;

  always @(*) begin
    perr_hit = 3'b000;
    perr_reason = {(3 * `CHX_PERR_W) {1'b0}};

    // response lanes
    for (i = 0; i < 2; i = i + 1) begin
      if (rsp_in_valid_reg[i] && rsp_in_miss_reg[i]) begin
        perr_hit[i] = 1'b1;
        perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
      end else if (ev_rsp_valid[i] && !rsp_taken[i]) begin
        perr_hit[i] = 1'b1;
        perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
      end else if (ev_rsp_valid[i] && ev_rsp_err[i*`CHX_ERR_W+:`CHX_ERR_W] != `CHX_ERR_OK) begin
        perr_hit[i] = 1'b1;
        perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_ERR;
      end else if (ev_rsp_valid[i] && rsp_misfit[i]) begin
        perr_hit[i] = 1'b1;
        perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_OPCODE;
      end else if (ev_rsp_valid[i] && rsp_state_bad[i]) begin
        perr_hit[i] = 1'b1;
        perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_STATE;
      end
    end

    // data channel
    if (dat_in_valid_reg && (dat_in_miss_reg || !dat_taken)) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
    end else if (beat_valid && beat_err) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_ERR;
    end else if (beat_valid && beat_be_bad) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_BE;
    end else if (beat_valid && dat_repeat) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_BEAT;
    end else if (beat_valid && dat_op_bad) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_OPCODE;
    end else if (beat_valid && dat_state_bad) begin
      perr_hit[2] = 1'b1;
      perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_STATE;
    end
  end

  // report register
  // The fields are reset as well, because both core copies are compared from reset on.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_proto_err_valid  <= 1'b0;
      ev_proto_err_more   <= 1'b0;
      ev_proto_err_agent  <= {`CHX_AGENT_W{1'b0}};
      ev_proto_err_chan   <= {`CHX_PCHAN_W{1'b0}};
      ev_proto_err_opcode <= {`CHX_DAT_OP_W{1'b0}};
      ev_proto_err_reason <= {`CHX_PERR_W{1'b0}};
    end else begin
      ev_proto_err_valid <= |perr_hit;
      ev_proto_err_more  <= (perr_hit[0] && perr_hit[1]) || (perr_hit[0] && perr_hit[2]) ||
          (perr_hit[1] && perr_hit[2]);
      if (perr_hit[0]) begin
        ev_proto_err_agent  <= rsp_agent[0+:`CHX_AGENT_W];
        ev_proto_err_chan   <= `CHX_PCHAN_RSP0;
        ev_proto_err_opcode <= rsp_in_op_reg[0+:`CHX_RSP_OP_W];
        ev_proto_err_reason <= perr_reason[0+:`CHX_PERR_W];
      end else if (perr_hit[1]) begin
        ev_proto_err_agent  <= rsp_agent[`CHX_AGENT_W+:`CHX_AGENT_W];
        ev_proto_err_chan   <= `CHX_PCHAN_RSP1;
        ev_proto_err_opcode <= rsp_in_op_reg[`CHX_RSP_OP_W+:`CHX_RSP_OP_W];
        ev_proto_err_reason <= perr_reason[`CHX_PERR_W+:`CHX_PERR_W];
      end else if (perr_hit[2]) begin
        ev_proto_err_agent  <= beat_agent;
        ev_proto_err_chan   <= `CHX_PCHAN_DAT;
        ev_proto_err_opcode <= beat_op;
        ev_proto_err_reason <= perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W];
      end
    end
  end

endmodule

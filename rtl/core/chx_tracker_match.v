// Matching by sender: the snoop phase and data transfers of every tracker entry.
//
// Each entry keeps the clusters that still owe an answer to its current snoop phase and those
// whose snoop data has started, with the first beat of every open transfer. We take the two
// response lanes in order and then the data beat, match each flit to the answer, CompAck or write
// beat it can be, and tell the entry what it completed and what was malformed.

`include "chx_defines.vh"

module chx_tracker_match #(
    parameter NUM_TRK = `CHX_NUM_TRK
) (
    input wire clk,
    input wire rst_n,

    // entry state
    input wire [            NUM_TRK-1:0] run,
    input wire [            NUM_TRK-1:0] ack_due,
    input wire [            NUM_TRK-1:0] data_due,
    input wire [ NUM_TRK*`CHX_REQ_W-1:0] req,
    input wire [NUM_TRK*`CHX_PLAN_W-1:0] plan,

    // phase changes
    input wire [      NUM_TRK-1:0] rel,
    input wire [      NUM_TRK-1:0] load,
    input wire [      NUM_TRK-1:0] evict,
    input wire [      NUM_TRK-1:0] snp_load,
    input wire                     d_snp1,
    input wire [  `CHX_PRES_W-1:0] d_snp1_tgt,
    input wire                     d_snp1_fwd,
    input wire [`CHX_SNP_OP_W-1:0] d_snp_op,

    // responses and the beat under judgement
    input wire [        NUM_TRK-1:0] rsp0_sel,
    input wire [        NUM_TRK-1:0] rsp1_sel,
    input wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    input wire [    2*`CHX_ST_W-1:0] ev_rsp_state,
    input wire [   2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire [ 2*`CHX_AGENT_W-1:0] rsp_agent,
    input wire [        NUM_TRK-1:0] beat_sel,
    input wire [   `CHX_AGENT_W-1:0] beat_agent,
    input wire [  `CHX_DAT_OP_W-1:0] beat_op,
    input wire                       beat_index,
    input wire                       beat_bad,
    input wire                       beat_state_bad,

    // what each entry completed
    output wire [`CHX_PRES_W-1:0] rebuild_pend,
    output wire [    NUM_TRK-1:0] snoops_idle,
    output wire [    NUM_TRK-1:0] ack_taken,
    output wire [    NUM_TRK-1:0] fwded_now,
    output wire [    NUM_TRK-1:0] fault_now,
    output wire [    NUM_TRK-1:0] data_done,
    output wire [    NUM_TRK-1:0] data_cancel,
    output wire [    NUM_TRK-1:0] snoop_data_done,

    // what each flit did
    output wire [NUM_TRK-1:0] rsp0_taken,
    output wire [NUM_TRK-1:0] rsp1_taken,
    output wire [NUM_TRK-1:0] rsp0_misfit,
    output wire [NUM_TRK-1:0] rsp1_misfit,
    output wire [NUM_TRK-1:0] rsp0_state_bad,
    output wire [NUM_TRK-1:0] rsp1_state_bad,
    output wire [NUM_TRK-1:0] dat_taken,
    output wire [NUM_TRK-1:0] dat_snoop,
    output wire [NUM_TRK-1:0] dat_repeat,
    output wire [NUM_TRK-1:0] dat_op_bad,
    output wire [NUM_TRK-1:0] dat_state_bad,
    output wire [NUM_TRK-1:0] dat_keep
);

  localparam PRES_W = `CHX_PRES_W;
  localparam OP_W = `CHX_DAT_OP_W;
  localparam REQ_W = `CHX_REQ_W;
  localparam PLAN_W = `CHX_PLAN_W;

  // phase and transfer state
  reg [NUM_TRK*PRES_W-1:0] pend_reg;
  reg [NUM_TRK*PRES_W-1:0] open_reg;
  reg [NUM_TRK-1:0] bcast_reg;
  reg [NUM_TRK-1:0] req_open_reg;
  reg [NUM_TRK-1:0] req_bad_reg;
  reg [NUM_TRK*`CHX_SNP_OP_W-1:0] kind_reg;
  reg [NUM_TRK-1:0] req_beat_reg;
  reg [NUM_TRK*OP_W-1:0] req_op_reg;
  reg [NUM_TRK*PRES_W-1:0] open_beat_reg;
  reg [NUM_TRK*PRES_W-1:0] open_bad_reg;

  wire [NUM_TRK*PRES_W-1:0] pend_next;
  wire [NUM_TRK*PRES_W-1:0] open_next;
  wire [NUM_TRK-1:0] bcast_next;
  wire [NUM_TRK-1:0] req_open_next;
  wire [NUM_TRK-1:0] req_bad_next;
  wire [NUM_TRK*`CHX_SNP_OP_W-1:0] kind_next;
  wire [NUM_TRK-1:0] req_beat_next;
  wire [NUM_TRK*OP_W-1:0] req_op_next;
  wire [NUM_TRK*PRES_W-1:0] open_beat_next;
  wire [NUM_TRK*PRES_W-1:0] open_bad_next;

  // write opcode that the request's data must carry
  function write_opcode_ok;
    input [`CHX_REQ_OP_W-1:0] request_op;
    input [`CHX_DAT_OP_W-1:0] data_op;
    begin
      if (request_op == `CHX_OP_WRITE_BACK) begin
        write_opcode_ok = data_op == `CHX_DAT_CB_WR_DATA || data_op == `CHX_DAT_CB_WR_CANCEL;
      end else begin
        write_opcode_ok = data_op == `CHX_DAT_NCB_WR_DATA;
      end
    end
  endfunction

  // STATE of a snoop answer that the snoop rules allow. A broadcast holder in S answers
  // SnpResp with its own state instead of forwarding.
  function snoop_state_ok;
    input [`CHX_SNP_OP_W-1:0] snoop_op;
    input broadcast;
    input fwded;
    input [`CHX_ST_W-1:0] state;
    begin
      if (!fwded) begin
        snoop_state_ok = state == `CHX_ST_I || (state == `CHX_ST_S && broadcast &&
                    (snoop_op == `CHX_SNP_SHARED_FWD || snoop_op == `CHX_SNP_ONCE_FWD));
      end else if (snoop_op == `CHX_SNP_SHARED_FWD) begin
        snoop_state_ok = state == `CHX_ST_S || state == `CHX_ST_O;
      end else if (snoop_op == `CHX_SNP_UNIQUE_FWD) begin
        snoop_state_ok = state == `CHX_ST_I;
      end else begin
        snoop_state_ok = state == `CHX_ST_S || state == `CHX_ST_E || state == `CHX_ST_O ||
                    state == `CHX_ST_M;
      end
    end
  endfunction

  function forwarding_snoop;
    input [`CHX_SNP_OP_W-1:0] snoop_op;
    begin
      forwarding_snoop = snoop_op == `CHX_SNP_SHARED_FWD ||
                snoop_op == `CHX_SNP_UNIQUE_FWD || snoop_op == `CHX_SNP_ONCE_FWD;
    end
  endfunction

  function [PRES_W-1:0] agent_bit;
    input [`CHX_AGENT_W-1:0] agent;
    begin
      agent_bit = {PRES_W{1'b0}};
      if (!agent[`CHX_AGENT_W-1]) agent_bit[agent[2:0]] = 1'b1;
    end
  endfunction
  // senders as presence bits, zero for an I/O agent, which is never snooped
  wire [`CHX_AGENT_W-1:0] agent0 = rsp_agent[0+:`CHX_AGENT_W];
  wire [`CHX_AGENT_W-1:0] agent1 = rsp_agent[`CHX_AGENT_W+:`CHX_AGENT_W];
  wire [PRES_W-1:0] sender0 = agent_bit(agent0);
  wire [PRES_W-1:0] sender1 = agent_bit(agent1);
  wire [PRES_W-1:0] sender_dat = agent_bit(beat_agent);
  wire [`CHX_RSP_OP_W-1:0] op0 = ev_rsp_op[0+:`CHX_RSP_OP_W];
  wire [`CHX_RSP_OP_W-1:0] op1 = ev_rsp_op[`CHX_RSP_OP_W+:`CHX_RSP_OP_W];
  wire [`CHX_ST_W-1:0] state0 = ev_rsp_state[0+:`CHX_ST_W];
  wire [`CHX_ST_W-1:0] state1 = ev_rsp_state[`CHX_ST_W+:`CHX_ST_W];

  // A new phase loads at a decision (the first snoop) or when the second snoop leaves.
  wire new_snp1 = d_snp1;
  wire [PRES_W-1:0] new_snp1_tgt = d_snp1_tgt;
  wire new_bcast = new_snp1 && d_snp1_fwd && |(new_snp1_tgt & (new_snp1_tgt - 1'b1));

  assign rebuild_pend = pend_reg[(NUM_TRK-1)*PRES_W+:PRES_W];

  genvar g;
  generate
    for (g = 0; g < NUM_TRK; g = g + 1) begin : g_entry
      localparam REBUILD_ENTRY = g == NUM_TRK - 1;

      // Only some fields of the stored request and plan are read here.
      // verilator lint_off UNUSEDSIGNAL
      wire [REQ_W-1:0] entry_req = req[g*REQ_W+:REQ_W];
      wire [PLAN_W-1:0] entry_plan = plan[g*PLAN_W+:PLAN_W];
      // verilator lint_on UNUSEDSIGNAL
      wire [`CHX_AGENT_W-1:0] agent = entry_req[`CHX_REQ_SRCID];
      wire [`CHX_SNP_OP_W-1:0] plan_snp2_op = entry_plan[`CHX_PLAN_SNP2_OP];
      wire [PRES_W-1:0] plan_snp2_tgt = entry_plan[`CHX_PLAN_SNP2_TGT];
      wire rel_here = rel[g];
      wire load_plan = load[g];
      wire entry_snp1 = new_snp1 && !evict[g];

      // snoop phase under way
      wire [PRES_W-1:0] pend = pend_reg[g*PRES_W+:PRES_W];
      wire [PRES_W-1:0] open = open_reg[g*PRES_W+:PRES_W];
      wire [`CHX_SNP_OP_W-1:0] kind = kind_reg[g*`CHX_SNP_OP_W+:`CHX_SNP_OP_W];
      wire kind_fwd = forwarding_snoop(kind);
      wire kind_data = kind == `CHX_SNP_INVALID || kind == `CHX_SNP_CLEAN_INV;
      assign snoops_idle[g] = pend == {PRES_W{1'b0}} && open == {PRES_W{1'b0}};

      // Responses are taken in lane order. A snoop answer is taken only from an agent
      // that still owes one, and a CompAck only from the requester. A response that fits
      // neither by opcode is taken as malformed: as the CompAck when its requester sends
      // it, else as the answer its sender owes.
      wire from_requester0 = run[g] && ack_due[g] && agent0 == agent;
      wire owes0 = run[g] && |(pend & sender0);
      wire fits0 = op0 == `CHX_RSP_SNP_RESP || (op0 == `CHX_RSP_SNP_RESP_FWDED && kind_fwd);
      wire snoop0_ok = rsp0_sel[g] && owes0 && fits0;
      wire ack0_ok = rsp0_sel[g] && !snoop0_ok && op0 == `CHX_RSP_COMP_ACK && from_requester0;
      wire ack0_misfit = rsp0_sel[g] && !snoop0_ok && !ack0_ok && from_requester0;
      wire snoop0_misfit = rsp0_sel[g] && !snoop0_ok && !ack0_ok && !ack0_misfit && owes0;
      wire ack0_taken = ack0_ok || ack0_misfit;
      wire [PRES_W-1:0] pend1 = pend & ~(sender0 &{PRES_W{snoop0_ok || snoop0_misfit}});

      wire from_requester1 = run[g] && ack_due[g] && !ack0_taken && agent1 == agent;
      wire owes1 = run[g] && |(pend1 & sender1);
      wire fits1 = op1 == `CHX_RSP_SNP_RESP || (op1 == `CHX_RSP_SNP_RESP_FWDED && kind_fwd);
      wire snoop1_ok = rsp1_sel[g] && owes1 && fits1;
      wire ack1_ok = rsp1_sel[g] && !snoop1_ok && op1 == `CHX_RSP_COMP_ACK && from_requester1;
      wire ack1_misfit = rsp1_sel[g] && !snoop1_ok && !ack1_ok && from_requester1;
      wire snoop1_misfit = rsp1_sel[g] && !snoop1_ok && !ack1_ok && !ack1_misfit && owes1;
      wire [PRES_W-1:0] pend2 = pend1 & ~(sender1 &{PRES_W{snoop1_ok || snoop1_misfit}});

      wire state0_bad = !snoop_state_ok(kind, bcast_reg[g], op0 == `CHX_RSP_SNP_RESP_FWDED, state0);
      wire state1_bad = !snoop_state_ok(kind, bcast_reg[g], op1 == `CHX_RSP_SNP_RESP_FWDED, state1);

      // A data beat belongs to the requester's write transfer when it comes from the
      // requester while write data is due, else to the snoop answer its sender owes or
      // has started. SnpCleanInvSet announces no data, so the rebuild tracker takes none.
      wire beat_here = beat_sel[g] && run[g];
      wire beat_requester = beat_here && data_due[g] && beat_agent == agent;
      wire beat_snooper = beat_here && !beat_requester && !REBUILD_ENTRY &&
                |((pend2 | open) & sender_dat);
      wire beat_second = beat_requester ? req_open_reg[g] : |(open & sender_dat);
      wire first_beat = beat_requester ? req_beat_reg[g] :
                |(open_beat_reg[g*PRES_W+:PRES_W] & sender_dat);
      wire first_bad = beat_requester ? req_bad_reg[g] :
                |(open_bad_reg[g*PRES_W+:PRES_W] & sender_dat);
      wire [OP_W-1:0] first_op = req_op_reg[g*OP_W+:OP_W];
      wire requester_op_bad = !write_opcode_ok(
          entry_req[`CHX_REQ_OPCODE], beat_op
      ) || (beat_second && !req_bad_reg[g] && beat_op != first_op);
      wire snooper_op_bad = beat_op != `CHX_DAT_SNP_RESP_DATA || !kind_data;
      wire pair_done = (beat_requester || beat_snooper) && beat_second;
      wire pair_bad = first_bad || beat_bad;

      wire snoopd_done = beat_snooper && beat_second;
      wire data_ok = beat_requester && beat_second;
      assign fwded_now[g] = (snoop0_ok && op0 == `CHX_RSP_SNP_RESP_FWDED) ||
                (snoop1_ok && op1 == `CHX_RSP_SNP_RESP_FWDED);
      // SnpRespFwded means the requester already has its CompData, so a bad STATE or ERR on
      // it is reported but sends no Comp FAULT after that final response.
      assign fault_now[g] = (snoop0_ok && op0 == `CHX_RSP_SNP_RESP &&
                (ev_rsp_err[0+:`CHX_ERR_W] != `CHX_ERR_OK || state0_bad)) ||
                (snoop1_ok && op1 == `CHX_RSP_SNP_RESP &&
                (ev_rsp_err[`CHX_ERR_W+:`CHX_ERR_W] != `CHX_ERR_OK || state1_bad)) ||
                snoop0_misfit || snoop1_misfit || (pair_done && pair_bad);

      // what each inbound flit did here
      assign rsp0_taken[g] = snoop0_ok || ack0_taken || snoop0_misfit;
      assign rsp1_taken[g] = snoop1_ok || ack1_ok || ack1_misfit || snoop1_misfit;
      assign rsp0_misfit[g] = ack0_misfit || snoop0_misfit;
      assign rsp1_misfit[g] = ack1_misfit || snoop1_misfit;
      assign rsp0_state_bad[g] = snoop0_ok && state0_bad;
      assign rsp1_state_bad[g] = snoop1_ok && state1_bad;
      assign dat_taken[g] = beat_requester || beat_snooper;
      assign dat_snoop[g] = beat_snooper;
      assign dat_repeat[g] = (beat_requester || beat_snooper) && beat_second &&
                first_beat == beat_index;
      assign dat_op_bad[g] = beat_requester ? requester_op_bad : beat_snooper && snooper_op_bad;
      assign dat_state_bad[g] = beat_snooper && beat_state_bad;
      assign dat_keep[g] = !dat_repeat[g] && ((beat_requester &&
                (beat_op == `CHX_DAT_CB_WR_DATA || beat_op == `CHX_DAT_NCB_WR_DATA)) ||
                (beat_snooper && beat_op == `CHX_DAT_SNP_RESP_DATA));


      // An agent leaves the pending set with its answer, or with the first beat of its
      // snoop data, which opens a transfer that its second beat closes.
      assign pend_next[g*PRES_W+:PRES_W] = rel_here ? {PRES_W{1'b0}} :
                load_plan ? (new_snp1_tgt & {PRES_W{entry_snp1}}) : snp_load[g] ? plan_snp2_tgt :
                pend2 & ~(sender_dat & {PRES_W{beat_snooper && !beat_second}});
      assign open_next[g*PRES_W+:PRES_W] = (rel_here || load_plan || snp_load[g]) ?
                {PRES_W{1'b0}} : (open | (sender_dat & {PRES_W{beat_snooper && !beat_second}})) &
                ~(sender_dat & {PRES_W{snoopd_done}});
      assign bcast_next[g] = !rel_here && (load_plan ? new_bcast && !evict[g] :
                bcast_reg[g] && !snp_load[g]);
      assign req_open_next[g] = !rel_here && !load_plan &&
                ((req_open_reg[g] && !data_ok) || (beat_requester && !beat_second));
      assign req_bad_next[g] = (beat_requester && !beat_second) ? beat_bad : req_bad_reg[g];
      assign req_beat_next[g] = (beat_requester && !beat_second) ? beat_index : req_beat_reg[g];
      assign req_op_next[g*OP_W+:OP_W] = (beat_requester && !beat_second) ? beat_op : first_op;
      assign open_beat_next[g*PRES_W+:PRES_W] = (beat_snooper && !beat_second) ?
                (open_beat_reg[g*PRES_W+:PRES_W] & ~sender_dat) |
                (sender_dat & {PRES_W{beat_index}}) : open_beat_reg[g*PRES_W+:PRES_W];
      assign open_bad_next[g*PRES_W+:PRES_W] = (beat_snooper && !beat_second) ?
                (open_bad_reg[g*PRES_W+:PRES_W] & ~sender_dat) |
                (sender_dat & {PRES_W{beat_bad}}) : open_bad_reg[g*PRES_W+:PRES_W];
      assign kind_next[g*`CHX_SNP_OP_W+:`CHX_SNP_OP_W] = (load_plan && entry_snp1) ? d_snp_op :
                snp_load[g] ? plan_snp2_op : kind;

      assign ack_taken[g] = ack0_taken || ack1_ok || ack1_misfit;
      assign data_done[g] = data_ok;
      assign data_cancel[g] = data_ok && (beat_op == `CHX_DAT_CB_WR_CANCEL || pair_bad);
      assign snoop_data_done[g] = snoopd_done && !pair_bad;
    end
  endgenerate

  // registers
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg     <= {(NUM_TRK * PRES_W) {1'b0}};
      open_reg     <= {(NUM_TRK * PRES_W) {1'b0}};
      bcast_reg    <= {NUM_TRK{1'b0}};
      req_open_reg <= {NUM_TRK{1'b0}};
      req_bad_reg  <= {NUM_TRK{1'b0}};
    end else begin
      pend_reg     <= pend_next;
      open_reg     <= open_next;
      bcast_reg    <= bcast_next;
      req_open_reg <= req_open_next;
      req_bad_reg  <= req_bad_next;
    end
  end

  // snoop kind and first beats, read only while their phase or transfer is open
  always @(posedge clk) begin
    kind_reg      <= kind_next;
    req_beat_reg  <= req_beat_next;
    req_op_reg    <= req_op_next;
    open_beat_reg <= open_beat_next;
    open_bad_reg  <= open_bad_next;
  end

endmodule

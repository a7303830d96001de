// Compare groups of the core's events: acceptance and move, tracker and read-queue releases, and
// errors and quarantine. The fence gates what they hand to the fault manager and the registers.

`include "chx_defines.vh"

module chx_lockstep_events #(
    parameter TRK_W = 6,
    parameter RDQ_W = `CHX_RDQ_W,
    parameter SET_W = `CHX_SET_W,
    parameter WAY_W = 4
) (
    input wire clk,

    // main core
    input wire                             main_acc_valid,
    input wire [                TRK_W-1:0] main_acc_trk,
    input wire [         `CHX_AGENT_W-1:0] main_acc_agent,
    input wire [         `CHX_TXNID_W-1:0] main_acc_txnid,
    input wire                             main_rel_valid,
    input wire [                TRK_W-1:0] main_rel_trk,
    input wire                             main_ev_move_valid,
    input wire [                TRK_W-1:0] main_ev_move_trk,
    input wire [                RDQ_W-1:0] main_ev_move_rdq,
    input wire [         `CHX_AGENT_W-1:0] main_ev_move_agent,
    input wire [         `CHX_TXNID_W-1:0] main_ev_move_txnid,
    input wire                             main_ev_move_ack,
    input wire                             main_rdq_rel_valid,
    input wire [                RDQ_W-1:0] main_rdq_rel_idx,
    input wire                             main_ev_ecc_ce_valid,
    input wire                             main_ev_ecc_ue_valid,
    input wire [                SET_W-1:0] main_ev_ecc_set,
    input wire [                WAY_W-1:0] main_ev_ecc_way,
    input wire [           `CHX_ECC_W-1:0] main_ev_ecc_syndrome,
    input wire                             main_ev_ecc_index_err,
    input wire [                WAY_W-1:0] main_ev_ecc_ce_way,
    input wire [           `CHX_ECC_W-1:0] main_ev_ecc_ce_syndrome,
    input wire [                  WAY_W:0] main_ev_ecc_ce_count,
    input wire [                  WAY_W:0] main_ev_ecc_ue_count,
    input wire                             main_ev_axi_err_valid,
    input wire                             main_ev_axi_err_write,
    input wire                             main_ev_proto_err_valid,
    input wire [          `CHX_ARID_W-1:0] main_ev_axi_err_id,
    input wire [                      1:0] main_ev_axi_err_resp,
    input wire                             main_ev_proto_err_more,
    input wire [         `CHX_AGENT_W-1:0] main_ev_proto_err_agent,
    input wire [         `CHX_PCHAN_W-1:0] main_ev_proto_err_chan,
    input wire [                      2:0] main_ev_proto_err_opcode,
    input wire [          `CHX_PERR_W-1:0] main_ev_proto_err_reason,
    input wire                             main_ev_quar_overflow,
    input wire [      `CHX_QUAR_DEPTH-1:0] main_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] main_quar_rebuild,

    // shadow core
    input wire                             shadow_acc_valid,
    input wire [                TRK_W-1:0] shadow_acc_trk,
    input wire [         `CHX_AGENT_W-1:0] shadow_acc_agent,
    input wire [         `CHX_TXNID_W-1:0] shadow_acc_txnid,
    input wire                             shadow_rel_valid,
    input wire [                TRK_W-1:0] shadow_rel_trk,
    input wire                             shadow_ev_move_valid,
    input wire [                TRK_W-1:0] shadow_ev_move_trk,
    input wire [                RDQ_W-1:0] shadow_ev_move_rdq,
    input wire [         `CHX_AGENT_W-1:0] shadow_ev_move_agent,
    input wire [         `CHX_TXNID_W-1:0] shadow_ev_move_txnid,
    input wire                             shadow_ev_move_ack,
    input wire                             shadow_rdq_rel_valid,
    input wire [                RDQ_W-1:0] shadow_rdq_rel_idx,
    input wire                             shadow_ev_ecc_ce_valid,
    input wire                             shadow_ev_ecc_ue_valid,
    input wire [                SET_W-1:0] shadow_ev_ecc_set,
    input wire [                WAY_W-1:0] shadow_ev_ecc_way,
    input wire [           `CHX_ECC_W-1:0] shadow_ev_ecc_syndrome,
    input wire                             shadow_ev_ecc_index_err,
    input wire [                WAY_W-1:0] shadow_ev_ecc_ce_way,
    input wire [           `CHX_ECC_W-1:0] shadow_ev_ecc_ce_syndrome,
    input wire [                  WAY_W:0] shadow_ev_ecc_ce_count,
    input wire [                  WAY_W:0] shadow_ev_ecc_ue_count,
    input wire                             shadow_ev_axi_err_valid,
    input wire                             shadow_ev_axi_err_write,
    input wire                             shadow_ev_proto_err_valid,
    input wire [          `CHX_ARID_W-1:0] shadow_ev_axi_err_id,
    input wire [                      1:0] shadow_ev_axi_err_resp,
    input wire                             shadow_ev_proto_err_more,
    input wire [         `CHX_AGENT_W-1:0] shadow_ev_proto_err_agent,
    input wire [         `CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan,
    input wire [                      2:0] shadow_ev_proto_err_opcode,
    input wire [          `CHX_PERR_W-1:0] shadow_ev_proto_err_reason,
    input wire                             shadow_ev_quar_overflow,
    input wire [      `CHX_QUAR_DEPTH-1:0] shadow_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild,

    // comparison, one bit per group
    input  wire [2:0] invert,
    input  wire       pass,
    output wire [2:0] mismatch,
    output wire [2:0] quiet,
    output wire       quar_overflow_delayed,

    // compared events that passed the fence
    output wire                             cmp_acc_valid,
    output wire [                TRK_W-1:0] cmp_acc_trk,
    output wire [         `CHX_AGENT_W-1:0] cmp_acc_agent,
    output wire [         `CHX_TXNID_W-1:0] cmp_acc_txnid,
    output wire                             cmp_rel_valid,
    output wire [                TRK_W-1:0] cmp_rel_trk,
    output wire                             cmp_move_valid,
    output wire [                TRK_W-1:0] cmp_move_trk,
    output wire [                RDQ_W-1:0] cmp_move_rdq,
    output wire [         `CHX_AGENT_W-1:0] cmp_move_agent,
    output wire [         `CHX_TXNID_W-1:0] cmp_move_txnid,
    output wire                             cmp_move_ack,
    output wire                             cmp_rdq_rel_valid,
    output wire [                RDQ_W-1:0] cmp_rdq_rel_idx,
    output wire                             cmp_ecc_ce_valid,
    output wire                             cmp_ecc_ue_valid,
    output wire [                SET_W-1:0] cmp_ecc_set,
    output wire [                WAY_W-1:0] cmp_ecc_way,
    output wire [           `CHX_ECC_W-1:0] cmp_ecc_syndrome,
    output wire                             cmp_ecc_index_err,
    output wire [                WAY_W-1:0] cmp_ecc_ce_way,
    output wire [           `CHX_ECC_W-1:0] cmp_ecc_ce_syndrome,
    output wire [                  WAY_W:0] cmp_ecc_ce_count,
    output wire [                  WAY_W:0] cmp_ecc_ue_count,
    output wire                             cmp_axi_err_valid,
    output wire                             cmp_axi_err_write,
    output wire [          `CHX_ARID_W-1:0] cmp_axi_err_id,
    output wire [                      1:0] cmp_axi_err_resp,
    output wire                             cmp_proto_err_valid,
    output wire                             cmp_proto_err_more,
    output wire [         `CHX_AGENT_W-1:0] cmp_proto_err_agent,
    output wire [         `CHX_PCHAN_W-1:0] cmp_proto_err_chan,
    output wire [                      2:0] cmp_proto_err_opcode,
    output wire [          `CHX_PERR_W-1:0] cmp_proto_err_reason,
    output wire [      `CHX_QUAR_DEPTH-1:0] cmp_quar_valid,
    output wire [`CHX_QUAR_DEPTH*SET_W-1:0] cmp_quar_set,
    output wire [      `CHX_QUAR_DEPTH-1:0] cmp_quar_rebuild
);

  localparam ACC_W = TRK_W + `CHX_AGENT_W + `CHX_TXNID_W;
  localparam MOVE_W = TRK_W + RDQ_W + `CHX_AGENT_W + `CHX_TXNID_W + 1;
  localparam ECC_W = SET_W + 2 * WAY_W + 2 * `CHX_ECC_W + 1 + 2 * (WAY_W + 1);
  localparam AXI_ERR_W = 1 + `CHX_ARID_W + 2;
  localparam PROTO_W = `CHX_AGENT_W + `CHX_PCHAN_W + 3 + `CHX_PERR_W;
  localparam QUAR_W = `CHX_QUAR_DEPTH * (2 + SET_W);

  // Bits of invert, mismatch and quiet
  localparam GROUP_ACC = 0;
  localparam GROUP_REL = 1;
  localparam GROUP_EVENTS = 2;

  // Acceptance and move events form one group, tracker and read-queue releases another. Each
  // event's payload is compared only with its own valid, and the comparator test inverts the
  // first event of a group.
  wire acc_valid_delayed;
  wire [ACC_W-1:0] acc_delayed;
  wire move_valid_delayed;
  wire [MOVE_W-1:0] move_delayed;
  wire rel_valid_delayed;
  wire rdq_rel_valid_delayed;
  wire [1:0] acc_mismatch;
  wire [1:0] acc_quiet;
  wire [1:0] rel_mismatch;
  wire [1:0] rel_quiet;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(ACC_W)
  ) u_cmp_acc (
      .clk         (clk),
      .main_ctrl   (main_acc_valid),
      .main_data   ({main_acc_trk, main_acc_agent, main_acc_txnid}),
      .shadow_ctrl (shadow_acc_valid),
      .shadow_data ({shadow_acc_trk, shadow_acc_agent, shadow_acc_txnid}),
      .invert      (invert[GROUP_ACC]),
      .delayed_ctrl(acc_valid_delayed),
      .delayed_data(acc_delayed),
      .mismatch    (acc_mismatch[0]),
      .quiet       (acc_quiet[0])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(MOVE_W)
  ) u_cmp_move (
      .clk(clk),
      .main_ctrl(main_ev_move_valid),
      .main_data({
        main_ev_move_trk, main_ev_move_rdq, main_ev_move_agent, main_ev_move_txnid, main_ev_move_ack
      }),
      .shadow_ctrl(shadow_ev_move_valid),
      .shadow_data({
        shadow_ev_move_trk,
        shadow_ev_move_rdq,
        shadow_ev_move_agent,
        shadow_ev_move_txnid,
        shadow_ev_move_ack
      }),
      .invert(1'b0),
      .delayed_ctrl(move_valid_delayed),
      .delayed_data(move_delayed),
      .mismatch(acc_mismatch[1]),
      .quiet(acc_quiet[1])
  );

  assign mismatch[GROUP_ACC] = |acc_mismatch;
  assign quiet[GROUP_ACC] = &acc_quiet;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(TRK_W)
  ) u_cmp_rel (
      .clk         (clk),
      .main_ctrl   (main_rel_valid),
      .main_data   (main_rel_trk),
      .shadow_ctrl (shadow_rel_valid),
      .shadow_data (shadow_rel_trk),
      .invert      (invert[GROUP_REL]),
      .delayed_ctrl(rel_valid_delayed),
      .delayed_data(cmp_rel_trk),
      .mismatch    (rel_mismatch[0]),
      .quiet       (rel_quiet[0])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(RDQ_W)
  ) u_cmp_rdq_rel (
      .clk         (clk),
      .main_ctrl   (main_rdq_rel_valid),
      .main_data   (main_rdq_rel_idx),
      .shadow_ctrl (shadow_rdq_rel_valid),
      .shadow_data (shadow_rdq_rel_idx),
      .invert      (1'b0),
      .delayed_ctrl(rdq_rel_valid_delayed),
      .delayed_data(cmp_rdq_rel_idx),
      .mismatch    (rel_mismatch[1]),
      .quiet       (rel_quiet[1])
  );

  assign mismatch[GROUP_REL] = |rel_mismatch;
  assign quiet[GROUP_REL] = &rel_quiet;


  // Error and quarantine events form one group of four comparators. Each event's payload is
  // compared only with its own valid, because payload flops carry no reset.
  wire [1:0] ecc_valid_delayed;
  wire [ECC_W-1:0] ecc_delayed;
  wire axi_err_valid_delayed;
  wire [AXI_ERR_W-1:0] axi_err_delayed;
  wire [1:0] proto_valid_delayed;
  wire [PROTO_W-1:0] proto_delayed;
  wire [QUAR_W:0] quar_delayed;
  wire unused_quar_data;
  wire [3:0] event_mismatch;
  wire [3:0] event_quiet;

  chx_lockstep_cmp #(
      .CTRL_W(2),
      .DATA_W(ECC_W)
  ) u_cmp_ecc (
      .clk(clk),
      .main_ctrl({main_ev_ecc_ce_valid, main_ev_ecc_ue_valid}),
      .main_data({
        main_ev_ecc_set,
        main_ev_ecc_way,
        main_ev_ecc_syndrome,
        main_ev_ecc_index_err,
        main_ev_ecc_ce_way,
        main_ev_ecc_ce_syndrome,
        main_ev_ecc_ce_count,
        main_ev_ecc_ue_count
      }),
      .shadow_ctrl({shadow_ev_ecc_ce_valid, shadow_ev_ecc_ue_valid}),
      .shadow_data({
        shadow_ev_ecc_set,
        shadow_ev_ecc_way,
        shadow_ev_ecc_syndrome,
        shadow_ev_ecc_index_err,
        shadow_ev_ecc_ce_way,
        shadow_ev_ecc_ce_syndrome,
        shadow_ev_ecc_ce_count,
        shadow_ev_ecc_ue_count
      }),
      .invert(invert[GROUP_EVENTS]),
      .delayed_ctrl(ecc_valid_delayed),
      .delayed_data(ecc_delayed),
      .mismatch(event_mismatch[0]),
      .quiet(event_quiet[0])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(AXI_ERR_W)
  ) u_cmp_axi_err (
      .clk         (clk),
      .main_ctrl   (main_ev_axi_err_valid),
      .main_data   ({main_ev_axi_err_write, main_ev_axi_err_id, main_ev_axi_err_resp}),
      .shadow_ctrl (shadow_ev_axi_err_valid),
      .shadow_data ({shadow_ev_axi_err_write, shadow_ev_axi_err_id, shadow_ev_axi_err_resp}),
      .invert      (1'b0),
      .delayed_ctrl(axi_err_valid_delayed),
      .delayed_data(axi_err_delayed),
      .mismatch    (event_mismatch[1]),
      .quiet       (event_quiet[1])
  );

  chx_lockstep_cmp #(
      .CTRL_W(2),
      .DATA_W(PROTO_W)
  ) u_cmp_proto (
      .clk(clk),
      .main_ctrl({main_ev_proto_err_valid, main_ev_proto_err_more}),
      .main_data({
        main_ev_proto_err_agent,
        main_ev_proto_err_chan,
        main_ev_proto_err_opcode,
        main_ev_proto_err_reason
      }),
      .shadow_ctrl({shadow_ev_proto_err_valid, shadow_ev_proto_err_more}),
      .shadow_data({
        shadow_ev_proto_err_agent,
        shadow_ev_proto_err_chan,
        shadow_ev_proto_err_opcode,
        shadow_ev_proto_err_reason
      }),
      .invert(1'b0),
      .delayed_ctrl(proto_valid_delayed),
      .delayed_data(proto_delayed),
      .mismatch(event_mismatch[2]),
      .quiet(event_quiet[2])
  );

  // quarantine table state, set fields masked by their valid bits so all of it is control
  wire [QUAR_W:0] main_quar;
  wire [QUAR_W:0] shadow_quar;

  genvar q;
  generate
    for (q = 0; q < `CHX_QUAR_DEPTH; q = q + 1) begin : g_quar
      assign main_quar[q*(2+SET_W)+:2+SET_W] = {
        main_quar_valid[q],
        main_quar_rebuild[q],
        main_quar_set[q*SET_W+:SET_W] & {SET_W{main_quar_valid[q]}}
      };
      assign shadow_quar[q*(2+SET_W)+:2+SET_W] = {
        shadow_quar_valid[q],
        shadow_quar_rebuild[q],
        shadow_quar_set[q*SET_W+:SET_W] & {SET_W{shadow_quar_valid[q]}}
      };
    end
  endgenerate

  assign main_quar[QUAR_W]   = main_ev_quar_overflow;
  assign shadow_quar[QUAR_W] = shadow_ev_quar_overflow;

  chx_lockstep_cmp #(
      .CTRL_W(QUAR_W + 1),
      .DATA_W(1)
  ) u_cmp_quar (
      .clk         (clk),
      .main_ctrl   (main_quar),
      .main_data   (1'b0),
      .shadow_ctrl (shadow_quar),
      .shadow_data (1'b0),
      .invert      (1'b0),
      .delayed_ctrl(quar_delayed),
      .delayed_data(unused_quar_data),
      .mismatch    (event_mismatch[3]),
      .quiet       (event_quiet[3])
  );

  assign mismatch[GROUP_EVENTS] = |event_mismatch;
  assign quiet[GROUP_EVENTS] = &event_quiet;

  assign quar_overflow_delayed = quar_delayed[QUAR_W];

  // Compared events that passed the fence
  assign cmp_acc_valid = acc_valid_delayed && pass;
  assign {cmp_acc_trk, cmp_acc_agent, cmp_acc_txnid} = acc_delayed;
  assign cmp_rel_valid = rel_valid_delayed && pass;
  assign cmp_move_valid = move_valid_delayed && pass;
  assign {cmp_move_trk, cmp_move_rdq, cmp_move_agent, cmp_move_txnid, cmp_move_ack} = move_delayed;
  assign cmp_rdq_rel_valid = rdq_rel_valid_delayed && pass;
  assign cmp_ecc_ce_valid = ecc_valid_delayed[1] && pass;
  assign cmp_ecc_ue_valid = ecc_valid_delayed[0] && pass;
  assign {
    cmp_ecc_set,
    cmp_ecc_way,
    cmp_ecc_syndrome,
    cmp_ecc_index_err,
    cmp_ecc_ce_way,
    cmp_ecc_ce_syndrome,
    cmp_ecc_ce_count,
    cmp_ecc_ue_count
  } = ecc_delayed;
  assign cmp_axi_err_valid = axi_err_valid_delayed && pass;
  assign {cmp_axi_err_write, cmp_axi_err_id, cmp_axi_err_resp} = axi_err_delayed;
  assign cmp_proto_err_valid = proto_valid_delayed[1] && pass;
  assign cmp_proto_err_more = proto_valid_delayed[0] && pass;
  assign {cmp_proto_err_agent, cmp_proto_err_chan, cmp_proto_err_opcode, cmp_proto_err_reason} =
      proto_delayed;

  generate
    for (q = 0; q < `CHX_QUAR_DEPTH; q = q + 1) begin : g_quar_out
      assign cmp_quar_valid[q] = quar_delayed[q*(2+SET_W)+1+SET_W] && pass;
      assign cmp_quar_rebuild[q] = quar_delayed[q*(2+SET_W)+SET_W] && pass;
      assign cmp_quar_set[q*SET_W+:SET_W] = quar_delayed[q*(2+SET_W)+:SET_W];
    end
  endgenerate


endmodule

// Observation points of the netlist slice. The core's own glue is flattened into the slice, so
// its ports are read on the slice's main_* nets, and every bus is split into bits.

`define CHX_GATES_SLICE0 u_dut.g_slice[0].u_slice.g_gates.u_slice

assign obs[k].acc_valid = `CHX_GATES_SLICE0.main_acc_valid;
assign obs[k].acc_trk = 8'({
  `CHX_GATES_SLICE0.\main_acc_trk[3] ,
  `CHX_GATES_SLICE0.\main_acc_trk[2] ,
  `CHX_GATES_SLICE0.\main_acc_trk[1] ,
  `CHX_GATES_SLICE0.\main_acc_trk[0]
});
assign obs[k].acc_agent = 4'({
  `CHX_GATES_SLICE0.\main_acc_agent[3] ,
  `CHX_GATES_SLICE0.\main_acc_agent[2] ,
  `CHX_GATES_SLICE0.\main_acc_agent[1] ,
  `CHX_GATES_SLICE0.\main_acc_agent[0]
});
assign obs[k].acc_txnid = 8'({
  `CHX_GATES_SLICE0.\main_acc_txnid[7] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[6] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[5] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[4] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[3] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[2] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[1] ,
  `CHX_GATES_SLICE0.\main_acc_txnid[0]
});
assign obs[k].rel_valid = `CHX_GATES_SLICE0.main_rel_valid;
assign obs[k].rel_trk = 8'({
  `CHX_GATES_SLICE0.\main_rel_trk[3] ,
  `CHX_GATES_SLICE0.\main_rel_trk[2] ,
  `CHX_GATES_SLICE0.\main_rel_trk[1] ,
  `CHX_GATES_SLICE0.\main_rel_trk[0]
});
assign obs[k].core_ready = `CHX_GATES_SLICE0.main_core_ready;
assign obs[k].move_valid = `CHX_GATES_SLICE0.main_ev_move_valid;
assign obs[k].move_trk = 8'({
  `CHX_GATES_SLICE0.\main_ev_move_trk[3] ,
  `CHX_GATES_SLICE0.\main_ev_move_trk[2] ,
  `CHX_GATES_SLICE0.\main_ev_move_trk[1] ,
  `CHX_GATES_SLICE0.\main_ev_move_trk[0]
});
assign obs[k].move_rdq = 8'({
  `CHX_GATES_SLICE0.\main_ev_move_rdq[5] ,
  `CHX_GATES_SLICE0.\main_ev_move_rdq[4] ,
  `CHX_GATES_SLICE0.\main_ev_move_rdq[3] ,
  `CHX_GATES_SLICE0.\main_ev_move_rdq[2] ,
  `CHX_GATES_SLICE0.\main_ev_move_rdq[1] ,
  `CHX_GATES_SLICE0.\main_ev_move_rdq[0]
});
assign obs[k].move_agent = 4'({
  `CHX_GATES_SLICE0.\main_ev_move_agent[3] ,
  `CHX_GATES_SLICE0.\main_ev_move_agent[2] ,
  `CHX_GATES_SLICE0.\main_ev_move_agent[1] ,
  `CHX_GATES_SLICE0.\main_ev_move_agent[0]
});
assign obs[k].move_txnid = 8'({
  `CHX_GATES_SLICE0.\main_ev_move_txnid[7] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[6] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[5] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[4] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[3] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[2] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[1] ,
  `CHX_GATES_SLICE0.\main_ev_move_txnid[0]
});
assign obs[k].move_ack = `CHX_GATES_SLICE0.main_ev_move_ack;
assign obs[k].rdq_rel_valid = `CHX_GATES_SLICE0.main_rdq_rel_valid;
assign obs[k].rdq_rel_idx = 8'({
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[5] ,
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[4] ,
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[3] ,
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[2] ,
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[1] ,
  `CHX_GATES_SLICE0.\main_rdq_rel_idx[0]
});
assign obs[k].rdq_count = 8'({
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[6] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[5] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[4] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[3] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[2] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[1] ,
  `CHX_GATES_SLICE0.\u_core_main.rdq_count[0]
});
assign obs[k].rid_count = 8'({
  `CHX_GATES_SLICE0.\u_core_main.rid_count[5] ,
  `CHX_GATES_SLICE0.\u_core_main.rid_count[4] ,
  `CHX_GATES_SLICE0.\u_core_main.rid_count[3] ,
  `CHX_GATES_SLICE0.\u_core_main.rid_count[2] ,
  `CHX_GATES_SLICE0.\u_core_main.rid_count[1] ,
  `CHX_GATES_SLICE0.\u_core_main.rid_count[0]
});
assign obs[k].wbq_count = 8'({
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[6] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[5] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[4] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[3] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[2] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[1] ,
  `CHX_GATES_SLICE0.\u_core_main.wbq_count[0]
});
assign obs[k].divergence = `CHX_GATES_SLICE0.u_lockstep.divergence;

`undef CHX_GATES_SLICE0

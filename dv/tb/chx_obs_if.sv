// Acceptance, release, read-queue and lockstep probes of one slice

interface chx_obs_if (
    input logic clk
);
  logic        acc_valid;
  logic [ 7:0] acc_trk;
  logic [ 3:0] acc_agent;
  logic [ 7:0] acc_txnid;
  logic        rel_valid;
  logic [ 7:0] rel_trk;
  logic        move_valid;
  logic [ 7:0] move_trk;
  logic [ 7:0] move_rdq;
  logic [ 3:0] move_agent;
  logic [ 7:0] move_txnid;
  logic        move_ack;
  logic        rdq_rel_valid;
  logic [ 7:0] rdq_rel_idx;
  logic [ 7:0] rdq_count;
  logic [ 7:0] rid_count;
  logic [ 7:0] wbq_count;
  logic        core_ready;
  logic        divergence;
  logic        fatal;
  // line-data commands at the main core's output
  logic        dbw_valid;
  logic [ 7:0] dbw_line;
  logic        dbw_beat;
  logic [ 1:0] dbw_gen;
  logic [33:0] dbw_addr;
  logic        w_valid;
  logic [ 7:0] w_line;
  logic        w_beat;
  logic [33:0] w_addr;
  logic        mdat_valid;
  logic [ 4:0] mdat_slot;
  logic [33:0] mdat_addr;
endinterface

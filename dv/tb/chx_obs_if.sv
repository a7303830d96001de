// Acceptance, release and lockstep probes of one slice

interface chx_obs_if (
    input logic clk
);
  logic       acc_valid;
  logic [7:0] acc_trk;
  logic [3:0] acc_agent;
  logic [7:0] acc_txnid;
  logic       rel_valid;
  logic [7:0] rel_trk;
  logic       core_ready;
  logic       divergence;
endinterface

// Core input vector of the lockstep tap, bit 0 first as the pipeline test numbers it

`include "chx_defines.vh"

module chx_lockstep_tap_vector #(
    parameter RB_W = 1 + `CHX_ARID_W + 2 + 1 + 1 + `CHX_AWID_W + 2,
    parameter TAP_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DATH_W + 6 + RB_W +
        `CHX_RAM_W + 1 + 16
) (
    input  wire                    s_req_valid,
    input  wire [  `CHX_REQ_W-1:0] s_req_flit,
    input  wire [             1:0] s_rsp_valid,
    input  wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input  wire                    s_dat_valid,
    input  wire [ `CHX_DATH_W-1:0] s_dat_flit,
    input  wire                    m_snp_crd,
    input  wire                    m_rsp_crd,
    input  wire                    m_dat_crd,
    input  wire                    ar_handshake,
    input  wire                    aw_handshake,
    input  wire                    w_handshake,
    input  wire [        RB_W-1:0] rb,
    input  wire [  `CHX_RAM_W-1:0] ram_rd_data,
    input  wire                    cfg_scrub_en,
    input  wire [            15:0] cfg_scrub_interval,
    output wire [       TAP_W-1:0] tap
);

  // registered R and B, handshakes in the two low bits
  wire [RB_W-3:0] rb_fields = rb[RB_W-1:2];
  wire b_event = rb[1];
  wire r_event = rb[0];

  assign tap = {
    ram_rd_data,
    s_dat_flit,
    rb_fields,
    s_rsp_flit,
    s_req_flit,
    cfg_scrub_interval,
    cfg_scrub_en,
    b_event,
    r_event,
    w_handshake,
    aw_handshake,
    ar_handshake,
    m_dat_crd,
    m_rsp_crd,
    m_snp_crd,
    s_dat_valid,
    s_rsp_valid,
    s_req_valid
  };

endmodule

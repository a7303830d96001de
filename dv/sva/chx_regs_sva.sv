// Bound checkers for the slice registers

module chx_regs_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        status_ready,
    input logic        status_fence,
    input logic        write_ctrl,
    input logic        write_interval,
    input logic        scrub_en_reg,
    input logic [15:0] scrub_interval_reg
);

  a_slverr_access :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  // Transfers complete only once the sweep is done or the slice is fenced
  a_ready_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_pready |-> status_ready || status_fence);

  // Configuration changes only by an APB write
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !write_ctrl && !write_interval |=> $stable(
      scrub_en_reg
  ) && $stable(
      scrub_interval_reg
  ));
  a_write_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_ctrl || write_interval |-> s_apb_psel && s_apb_penable);

endmodule

bind chx_regs chx_regs_sva u_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .status_ready      (status_ready),
    .status_fence      (status_fence),
    .write_ctrl        (write_ctrl),
    .write_interval    (write_interval),
    .scrub_en_reg      (scrub_en_reg),
    .scrub_interval_reg(scrub_interval_reg)
);

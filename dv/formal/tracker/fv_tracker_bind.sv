// Tracker checker bound into the tracker, for the unit and top-level simulations

bind chx_tracker fv_tracker_check #(
    .NUM_TRK(NUM_TRK),
    .TRK_W  (TRK_W)
) u_fv_tracker_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .iss_valid     (iss_valid),
    .iss_kind      (iss_kind),
    .iss_trk       (iss_trk),
    .d_ev_valid    (d_ev_valid),
    .d_ev_trk      (d_ev_trk),
    .free_reg      (free_reg),
    .cam_reg       (cam_reg),
    .chain_wait_reg(chain_wait_reg),
    .read_wait_reg (read_wait_reg),
    .run_reg       (run_reg),
    .replay_reg    (replay_reg),
    .write_wait_reg(write_wait_reg),
    .req_reg       (req_reg)
);

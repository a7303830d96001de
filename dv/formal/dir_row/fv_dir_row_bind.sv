// Directory-row checker bound to stage D through the snoop-filter pipeline, for the unit and top-level simulations

bind chx_sf_pipe fv_dir_row_check #(
    .NUM_WAYS(NUM_WAYS),
    .WAY_W(WAY_W)
) u_fv_dir_row_check (
    .clk(clk),
    .pass_valid(u_decide.pass_valid),
    .pass_kind(u_decide.pass_kind),
    .pass_req(u_decide.pass_req),
    .entries(u_decide.entries),
    .ue_ways(u_decide.ue_ways),
    .hit(u_decide.hit),
    .hit_way(u_decide.hit_way),
    .d_action(u_decide.d_action),
    .d_way(u_decide.d_way),
    .d_plan(u_decide.d_plan),
    .d_ev_valid(u_decide.d_ev_valid),
    .d_ev_tgt(u_decide.d_ev_tgt),
    .broadcast(u_decide.broadcast),
    .reb_clear(u_decide.reb_clear),
    .wr_entries(u_decide.wr_entries)
);

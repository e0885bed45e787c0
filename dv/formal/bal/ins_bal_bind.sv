// Balancer checks bound into the units

bind ins_bal_table ins_bal_table_check #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES)
) u_table_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_adaptive (i_adaptive),
    .i_accept   (i_accept_nxt),
    .i_congested(i_congested),
    .i_req      (req_r),
    .i_choice   (rsp_nxt),
    .i_rsp      (rsp_r),
    .i_clear    (i_clear),
    .i_wr_valid (i_wr_valid),
    .i_wr_bucket(i_wr_bucket),
    .i_wr_plane (i_wr_plane),
    .i_fill     (fill_r),
    .i_entry    (entry_r),
    .i_ptr      (ptr_r)
);

bind ins_bal_state ins_bal_state_check #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES)
) u_state_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_enable      (i_enable),
    .i_inflight    (i_inflight),
    .i_bind_pending(i_bind_pending),
    .i_ready_empty (i_ready_empty),
    .i_plane_idle  (i_plane_idle),
    .i_accept      (o_accept_nxt),
    .i_state       (state_r)
);

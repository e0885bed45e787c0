// Balancer proof harness
module fv_bal
  import ins_pkg::*;
#(
    parameter int NUM_PORTS  = 4,
    parameter int NUM_PLANES = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input mgmt_cfg_t                  i_cfg,
    input bal_req_t                   i_req         [ NUM_PORTS][NUM_SEGS],
    input logic      [NUM_PLANES-1:0] i_bind_pending[ NUM_PORTS],
    input logic      [NUM_PLANES-1:0] i_ready_empty [ NUM_PORTS],
    input logic      [NUM_PLANES-1:0] i_plane_idle,
    input logic      [ NUM_PORTS-1:0] i_congested   [NUM_PLANES],
    input logic      [NUM_PLANES-1:0] i_release,

    // Plan writes from any planner
    input logic                i_clear,
    input logic                i_wr_valid,
    input logic [BUCKET_W-1:0] i_wr_bucket,
    input logic [ PLANE_W-1:0] i_wr_plane,
    input logic [BUCKET_W-1:0] i_rd_bucket,

    // The row whose contents and answers are checked, any row but the same in every cycle
    input logic [BUCKET_W-1:0] i_watch
);

  localparam int FILL_W = $clog2(NUM_PLANES + 1);

  bal_rsp_t                      rsp            [ NUM_PORTS] [NUM_SEGS];
  logic         [NUM_PLANES-1:0] plane_enable;
  plane_state_e                  plane_state    [NUM_PLANES];
  logic         [NUM_PLANES-1:0] disabled_event;
  logic                          refused_event;

  logic                          first_r = 1'b1;
  logic         [NUM_PLANES-1:0] bound;
  logic         [NUM_PLANES-1:0] held_r;
  logic         [NUM_PLANES-1:0] shown;

  logic         [NUM_PLANES-1:0] accept_nxt;
  logic         [NUM_PLANES-1:0] accept_ahead;
  logic         [NUM_PLANES-1:0] enable_r;
  logic         [   NUM_VCS-1:0] adaptive_r;

  // Settings through registers, as in ins_bal
  always_ff @(posedge i_clk) begin
    enable_r   <= i_cfg.plane_enable[NUM_PLANES-1:0];
    adaptive_r <= i_cfg.vc_adaptive;
  end
  logic         [NUM_PLANES-1:0] inflight;
  logic         [    FILL_W-1:0] rd_fill;
  logic         [   PLANE_W-1:0] rd_last;

  ins_bal_state #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_state (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_enable               (enable_r),
      .i_enable_ahead         (i_cfg.plane_enable[NUM_PLANES-1:0]),
      .i_inflight             (inflight),
      .i_bind_pending         (i_bind_pending),
      .i_ready_empty          (i_ready_empty),
      .i_plane_idle           (i_plane_idle),
      .o_accept_nxt           (accept_nxt),
      .o_accept_ahead         (accept_ahead),
      .o_plane_enable         (plane_enable),
      .o_plane_state          (plane_state),
      .o_plane_disabled_event (disabled_event),
      .o_disable_refused_event(refused_event)
  );

  ins_bal_table #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_adaptive  (adaptive_r),
      .i_accept_nxt(accept_nxt),
      .i_accept_ahead(accept_ahead),
      .i_congested (i_congested),
      .i_req       (i_req),
      .o_rsp       (rsp),
      .o_inflight  (inflight),
      .i_clear     (i_clear),
      .i_wr_valid  (i_wr_valid),
      .i_wr_bucket (i_wr_bucket),
      .i_wr_plane  (i_wr_plane),
      .i_rd_bucket (i_rd_bucket),
      .o_rd_fill   (rd_fill),
      .o_rd_last   (rd_last)
  );

  localparam int HOLD_W = $clog2(DRAIN_HOLD + 1);

  logic         [  BUCKET_W-1:0] watch_r;
  logic         [NUM_PLANES-1:0] inflight_seen;
  logic         [NUM_PLANES-1:0] quiet;
  logic         [    HOLD_W-1:0] quiet_run_r    [NUM_PLANES];
  plane_state_e                  state_prev_r   [NUM_PLANES];
  logic         [NUM_PLANES-1:0] active;
  logic         [NUM_PLANES-1:0] stop;
  logic         [NUM_PLANES-1:0] keep;
  logic         [NUM_PLANES-1:0] accept_expected;

  // Check one row, chosen freely at the start
  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  always_comb begin
    if (!first_r) begin
      assume (i_watch == watch_r);
    end
  end

  ins_bal_row_check #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES)
  ) u_row_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_row      (i_watch),
      .i_adaptive (adaptive_r),
      .i_accept   (accept_nxt),
      .i_congested(i_congested),
      .i_req      (u_table.req_r),
      .i_choice   (u_table.rsp_nxt),
      .i_clear    (i_clear),
      .i_wr_valid (i_wr_valid),
      .i_wr_bucket(i_wr_bucket),
      .i_wr_plane (i_wr_plane),
      .i_fill     (u_table.fill_r[i_watch]),
      .i_entry    (u_table.entry_r[i_watch]),
      .i_ptr      (u_table.ptr_r[i_watch])
  );

  // Start in reset
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
  end

  // Requests come from their own ingress group, plans name real planes
  always_comb begin
    if (i_wr_valid) begin
      assume (i_wr_plane < PLANE_W'(NUM_PLANES));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (i_req[p][l].valid) begin
          assume (32'(i_req[p][l].bucket[BUCKET_W-1:BUCKET_W-$clog2(NUM_PORTS)]) == p);
        end
      end
    end
  end

  // Track planes that hold a bound TLP somewhere downstream
  always_comb begin
    bound = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (rsp[p][l].valid) begin
          bound[rsp[p][l].plane[0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= (held_r & ~i_release) | bound;
    end
  end

  // A held TLP shows in a pending bind, a ready FIFO or the plane
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      shown[k] = !i_plane_idle[k];
      for (int p = 0; p < NUM_PORTS; p++) begin
        shown[k] = shown[k] || i_bind_pending[p][k] || !i_ready_empty[p][k];
      end
      if (i_rst_n && held_r[k]) begin
        assume (shown[k]);
      end
    end
  end

  // Answers name ACTIVE planes only, and DISABLED is entered only with nothing held
  always_comb begin
    if (i_rst_n && !first_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int l = 0; l < NUM_SEGS; l++) begin
          if (rsp[p][l].valid) begin
            assert (rsp[p][l].plane < PLANE_W'(NUM_PLANES));
            assert (plane_state[rsp[p][l].plane[0]] == PLANE_ACTIVE);
          end
        end
      end
      for (int k = 0; k < NUM_PLANES; k++) begin
        if (plane_state[k] == PLANE_DISABLED) begin
          assert (!held_r[k]);
          assert (!plane_enable[k]);
        end
      end
    end
  end

  // Count the cycles in a row in which each plane is quiet, from the ports alone
  always_comb begin
    inflight_seen = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_SEGS; l++) begin
        if (rsp[p][l].valid) begin
          inflight_seen[rsp[p][l].plane[0]] = 1'b1;
        end
      end
    end
    for (int k = 0; k < NUM_PLANES; k++) begin
      quiet[k] = !inflight_seen[k] && i_plane_idle[k];
      for (int p = 0; p < NUM_PORTS; p++) begin
        quiet[k] = quiet[k] && !i_bind_pending[p][k] && i_ready_empty[p][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      state_prev_r[k] <= plane_state[k];
      if (!i_rst_n || !quiet[k]) begin
        quiet_run_r[k] <= '0;
      end else if (quiet_run_r[k] != HOLD_W'(DRAIN_HOLD)) begin
        quiet_run_r[k] <= quiet_run_r[k] + 1'b1;
      end
    end
  end

  // Planes that accept lookups follow the states and the registered enables
  always_comb begin
    for (int k = 0; k < NUM_PLANES; k++) begin
      active[k] = (plane_state[k] == PLANE_ACTIVE);
    end
    stop            = active & ~enable_r;
    keep            = ((active & ~stop) == '0) ? (stop & (~stop + 1'b1)) : '0;
    accept_expected = active & ~(stop & ~keep);
  end

  // A plane is disabled only after DRAIN_HOLD quiet cycles, binds in the lookup pipeline
  // included, and the accepting set is what the states allow
  always_comb begin
    if (i_rst_n && !first_r) begin
      for (int k = 0; k < NUM_PLANES; k++) begin
        assert (plane_state[k] inside {PLANE_ACTIVE, PLANE_DRAINING, PLANE_DISABLED});
        if (state_prev_r[k] == PLANE_DRAINING && plane_state[k] == PLANE_DISABLED) begin
          assert (quiet_run_r[k] == HOLD_W'(DRAIN_HOLD));
        end
      end
      assert (accept_nxt == accept_expected);
      assert (accept_nxt != '0);
    end
  end

endmodule
